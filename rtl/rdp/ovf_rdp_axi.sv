// AXI4 manager of the range-Doppler engine: read segments in, write streams out, first error kept.
module ovf_rdp_axi
  import ovf_rdp_pkg::*, ovf_bus_pkg::*;
#(
  parameter ovf_rdp_cfg_t Cfg       = RdpDefaultCfg,
  parameter type          axi_req_t = ovf_axi_req_t,
  parameter type          axi_rsp_t = ovf_axi_rsp_t
) (
  input  logic                            clk_i,
  // The reset also drives RREADY and BREADY and gates the R and B valids
  /* verilator lint_off SYNCASYNCNET */
  input  logic                            rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                            clear_i,
  input  logic                            stop_i,
  input  rdp_window_t                     window_i,
  output axi_req_t                        axi_req_o,
  input  axi_rsp_t                        axi_rsp_i,
  input  logic                            rd_seg_valid_i,
  input  rdp_segment_t                    rd_seg_i,
  output logic                            rd_seg_ready_o,
  output logic                            rd_beat_valid_o,
  output rdp_read_beat_t                  rd_beat_o,
  input  logic                            rd_beat_ready_i,
  input  logic           [NumStreams-1:0] wr_seg_valid_i,
  input  rdp_segment_t                    wr_seg_i       [NumStreams],
  output logic           [NumStreams-1:0] wr_seg_ready_o,
  input  logic           [NumStreams-1:0] wr_beat_valid_i,
  input  logic           [          63:0] wr_beat_i      [NumStreams],
  output logic           [NumStreams-1:0] wr_beat_ready_o,
  output rdp_bus_error_t                  error_o,
  output logic                            rd_idle_o,
  output logic                            wr_idle_o
);

  localparam int unsigned ReadBufferBeats = 128;
  localparam int unsigned StreamBeats = 2 * AxiMaxBurstBeats;
  localparam int unsigned MaxReadBursts = 16;
  localparam int unsigned MaxWriteBursts = 16;
  localparam int unsigned IdWidth = Cfg.AxiIdWidth;
  localparam int unsigned BusAddrWidth = Cfg.AxiAddrWidth;
  localparam logic [2:0] AxiProtData = 3'b010;  // unprivileged, non-secure, data

  // RESPONSE READY
  // RREADY and BREADY are low only while the block is in reset. The reset is
  // released synchronously, so it is used here as an ordinary input.
  logic ready;

  assign ready = rst_ni;

  // ERROR AND STOP
  // A response error or a refusal stops new bursts in the cycle it is seen.
  // The abort that drops data follows from the error register or stop_i.
  rdp_bus_error_t       error_q;
  logic                 rd_refuse;
  logic                 rd_resp_error;
  logic           [1:0] rd_resp;
  logic                 wr_refuse;
  logic                 wr_resp_error;
  logic           [1:0] wr_resp;
  logic                 abort;
  logic                 refuse_ok;
  logic                 issue_ok;

  assign abort = error_q.valid || stop_i;
  assign refuse_ok = !abort && !rd_resp_error && !wr_resp_error;
  assign issue_ok = refuse_ok && !rd_refuse && !wr_refuse;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else if (clear_i) begin
      error_q <= '0;
    end else if (!error_q.valid) begin
      if (rd_resp_error) begin
        error_q <= '{valid: 1'b1, write: 1'b0, local_refusal: 1'b0, resp: rd_resp};
      end else if (wr_resp_error) begin
        error_q <= '{valid: 1'b1, write: 1'b1, local_refusal: 1'b0, resp: wr_resp};
      end else if (rd_refuse) begin
        error_q <= '{valid: 1'b1, write: 1'b0, local_refusal: 1'b1, resp: AxiRespOkay};
      end else if (wr_refuse) begin
        error_q <= '{valid: 1'b1, write: 1'b1, local_refusal: 1'b1, resp: AxiRespOkay};
      end
    end
  end

  assign error_o = error_q;

  // READ SIDE
  logic                 ar_valid;
  logic [AddrWidth-1:0] ar_addr;
  logic [          7:0] ar_len;

  ovf_rdp_axi_rd #(
    .BufferBeats(ReadBufferBeats),
    .MaxBursts  (MaxReadBursts)
  ) u_rd (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (clear_i),
    .abort_i        (abort),
    .refuse_ok_i    (refuse_ok),
    .issue_ok_i     (issue_ok),
    .window_i       (window_i),
    .rd_seg_valid_i (rd_seg_valid_i),
    .rd_seg_i       (rd_seg_i),
    .rd_seg_ready_o (rd_seg_ready_o),
    .rd_beat_valid_o(rd_beat_valid_o),
    .rd_beat_o      (rd_beat_o),
    .rd_beat_ready_i(rd_beat_ready_i),
    .ar_valid_o     (ar_valid),
    .ar_addr_o      (ar_addr),
    .ar_len_o       (ar_len),
    .ar_ready_i     (axi_rsp_i.ar_ready),
    .r_valid_i      (axi_rsp_i.r_valid && ready),
    .r_data_i       (axi_rsp_i.r.data),
    .r_resp_i       (axi_rsp_i.r.resp),
    .r_last_i       (axi_rsp_i.r.last),
    .refuse_o       (rd_refuse),
    .resp_error_o   (rd_resp_error),
    .resp_o         (rd_resp),
    .idle_o         (rd_idle_o)
  );

  // WRITE SIDE
  logic                 aw_valid;
  logic [AddrWidth-1:0] aw_addr;
  logic [          7:0] aw_len;
  logic                 w_valid;
  logic [         63:0] w_data;
  logic [          7:0] w_strb;
  logic                 w_last;

  ovf_rdp_axi_wr #(
    .StreamBeats(StreamBeats),
    .MaxBursts  (MaxWriteBursts)
  ) u_wr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (clear_i),
    .abort_i        (abort),
    .refuse_ok_i    (refuse_ok),
    .issue_ok_i     (issue_ok),
    .zero_strobe_i  (!issue_ok),
    .window_i       (window_i),
    .wr_seg_valid_i (wr_seg_valid_i),
    .wr_seg_i       (wr_seg_i),
    .wr_seg_ready_o (wr_seg_ready_o),
    .wr_beat_valid_i(wr_beat_valid_i),
    .wr_beat_i      (wr_beat_i),
    .wr_beat_ready_o(wr_beat_ready_o),
    .aw_valid_o     (aw_valid),
    .aw_addr_o      (aw_addr),
    .aw_len_o       (aw_len),
    .aw_ready_i     (axi_rsp_i.aw_ready),
    .w_valid_o      (w_valid),
    .w_data_o       (w_data),
    .w_strb_o       (w_strb),
    .w_last_o       (w_last),
    .w_ready_i      (axi_rsp_i.w_ready),
    .b_valid_i      (axi_rsp_i.b_valid && ready),
    .b_resp_i       (axi_rsp_i.b.resp),
    .refuse_o       (wr_refuse),
    .resp_error_o   (wr_resp_error),
    .resp_o         (wr_resp),
    .idle_o         (wr_idle_o)
  );

  // BUS REQUEST
  always_comb begin
    axi_req_o          = '0;

    axi_req_o.ar_valid = ar_valid;
    axi_req_o.ar.id    = IdWidth'(0);
    axi_req_o.ar.addr  = BusAddrWidth'(ar_addr);
    axi_req_o.ar.len   = ar_len;
    axi_req_o.ar.size  = AxiSize64;
    axi_req_o.ar.burst = AxiBurstIncr;
    axi_req_o.ar.prot  = AxiProtData;

    axi_req_o.aw_valid = aw_valid;
    axi_req_o.aw.id    = IdWidth'(0);
    axi_req_o.aw.addr  = BusAddrWidth'(aw_addr);
    axi_req_o.aw.len   = aw_len;
    axi_req_o.aw.size  = AxiSize64;
    axi_req_o.aw.burst = AxiBurstIncr;
    axi_req_o.aw.prot  = AxiProtData;

    axi_req_o.w_valid  = w_valid;
    axi_req_o.w.data   = w_data;
    axi_req_o.w.strb   = w_strb;
    axi_req_o.w.last   = w_last;

    axi_req_o.r_ready  = ready;
    axi_req_o.b_ready  = ready;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_ar_held :
  assert property (axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));
  a_aw_held :
  assert property (axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));
  a_w_held :
  assert property (axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));
  a_ready_high :
  assert property (axi_req_o.r_ready && axi_req_o.b_ready);
  a_id_zero :
  assert property (axi_rsp_i.r_valid |-> axi_rsp_i.r.id == '0);
  a_b_id_zero :
  assert property (axi_rsp_i.b_valid |-> axi_rsp_i.b.id == '0);
  a_no_read_after_error :
  assert property (abort && !(axi_req_o.ar_valid && !axi_rsp_i.ar_ready) |=> !axi_req_o.ar_valid);
  a_no_write_after_error :
  assert property (abort && !(axi_req_o.aw_valid && !axi_rsp_i.aw_ready) |=> !axi_req_o.aw_valid);
  a_error_sticky :
  assert property (error_q.valid && !clear_i |=> $stable(error_q));
  a_addr_space :
  assert property ((BusAddrWidth >= AddrWidth)
    || ((ar_addr >> BusAddrWidth) == '0 && (aw_addr >> BusAddrWidth) == '0));
`endif

endmodule
