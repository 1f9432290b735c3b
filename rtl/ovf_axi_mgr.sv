// AXI4 manager shared by the clients, one AXI ID per client.
module ovf_axi_mgr
  import ovf_pkg::*, ovf_bus_pkg::*;
#(
  parameter ovf_cfg_t Cfg       = OvfDefaultCfg,
  parameter type      axi_req_t = ovf_axi_req_t,
  parameter type      axi_rsp_t = ovf_axi_rsp_t
) (
  input  logic                           clk_i,
  // The reset also drives RREADY and BREADY and gates the R and B valids
  /* verilator lint_off SYNCASYNCNET */
  input  logic                           rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  output axi_req_t                       axi_req_o,
  input  axi_rsp_t                       axi_rsp_i,
  input  logic         [Cfg.Clients-1:0] rd_req_valid_i,
  input  ovf_rd_req_t                    rd_req_i            [Cfg.Clients],
  output logic         [Cfg.Clients-1:0] rd_req_ready_o,
  output logic         [Cfg.Clients-1:0] rd_beat_valid_o,
  output ovf_rd_beat_t                   rd_beat_o,
  output logic         [Cfg.Clients-1:0] rd_outstanding_o,
  input  logic         [Cfg.Clients-1:0] wr_req_valid_i,
  input  ovf_wr_req_t                    wr_req_i            [Cfg.Clients],
  output logic         [Cfg.Clients-1:0] wr_req_ready_o,
  input  logic         [Cfg.Clients-1:0] wr_beat_valid_i,
  input  ovf_wr_beat_t                   wr_beat_i           [Cfg.Clients],
  output logic         [Cfg.Clients-1:0] wr_beat_ready_o,
  output logic         [Cfg.Clients-1:0] wr_resp_valid_o,
  output logic                           wr_resp_error_o,
  output logic         [Cfg.Clients-1:0] wr_outstanding_o,
  output logic                           rd_chk_valid_o,
  output logic         [ClientWidth-1:0] rd_chk_client_o,
  output logic         [  AddrWidth-1:0] rd_chk_addr_o,
  output logic         [  AddrWidth-1:0] rd_chk_last_o,
  output logic                           rd_chk_load_o,
  output logic                           rd_chk_next_valid_o,
  output logic         [ClientWidth-1:0] rd_chk_next_client_o,
  output logic         [  AddrWidth-1:0] rd_chk_next_addr_o,
  output logic         [  AddrWidth-1:0] rd_chk_next_last_o,
  input  logic                           rd_chk_ok_i,
  output logic                           wr_chk_valid_o,
  output logic         [ClientWidth-1:0] wr_chk_client_o,
  output logic         [  AddrWidth-1:0] wr_chk_addr_o,
  output logic         [  AddrWidth-1:0] wr_chk_last_o,
  output logic                           wr_chk_load_o,
  output logic                           wr_chk_next_valid_o,
  output logic         [ClientWidth-1:0] wr_chk_next_client_o,
  output logic         [  AddrWidth-1:0] wr_chk_next_addr_o,
  output logic         [  AddrWidth-1:0] wr_chk_next_last_o,
  input  logic                           wr_chk_ok_i
);

  localparam int unsigned IdWidth = Cfg.AxiIdWidth;
  localparam int unsigned BusAddrWidth = Cfg.AxiAddrWidth;
  localparam logic [2:0] AxiProtData = 3'b010;  // unprivileged, non-secure, data

  // RESPONSE READY
  // RREADY and BREADY are low only while the block is in reset. The reset is
  // released synchronously, so it is used here as an ordinary input.
  logic ready;

  assign ready = rst_ni;

  // RESPONSE DECODE
  logic                   r_valid;
  logic [ClientWidth-1:0] r_client;
  logic                   r_error;
  logic                   b_valid;
  logic [ClientWidth-1:0] b_client;
  logic                   b_error;

  assign r_valid  = axi_rsp_i.r_valid && ready;
  assign r_client = ClientWidth'(axi_rsp_i.r.id);
  assign r_error  = axi_rsp_i.r.resp[1];
  assign b_valid  = axi_rsp_i.b_valid && ready;
  assign b_client = ClientWidth'(axi_rsp_i.b.id);
  assign b_error  = axi_rsp_i.b.resp[1];

  // READ SIDE
  logic                   ar_valid;
  logic [ClientWidth-1:0] ar_client;
  logic [  AddrWidth-1:0] ar_addr;
  logic [            7:0] ar_len;

  ovf_axi_rd #(
    .Cfg(Cfg)
  ) u_axi_rd (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .rd_req_valid_i   (rd_req_valid_i),
    .rd_req_i         (rd_req_i),
    .rd_req_ready_o   (rd_req_ready_o),
    .rd_beat_valid_o  (rd_beat_valid_o),
    .rd_beat_o        (rd_beat_o),
    .rd_outstanding_o (rd_outstanding_o),
    .chk_valid_o      (rd_chk_valid_o),
    .chk_client_o     (rd_chk_client_o),
    .chk_addr_o       (rd_chk_addr_o),
    .chk_last_o       (rd_chk_last_o),
    .chk_load_o       (rd_chk_load_o),
    .chk_next_valid_o (rd_chk_next_valid_o),
    .chk_next_client_o(rd_chk_next_client_o),
    .chk_next_addr_o  (rd_chk_next_addr_o),
    .chk_next_last_o  (rd_chk_next_last_o),
    .chk_ok_i         (rd_chk_ok_i),
    .ar_valid_o       (ar_valid),
    .ar_client_o      (ar_client),
    .ar_addr_o        (ar_addr),
    .ar_len_o         (ar_len),
    .ar_ready_i       (axi_rsp_i.ar_ready),
    .r_valid_i        (r_valid),
    .r_client_i       (r_client),
    .r_data_i         (axi_rsp_i.r.data),
    .r_error_i        (r_error),
    .r_last_i         (axi_rsp_i.r.last)
  );

  // WRITE SIDE
  logic                   aw_valid;
  logic [ClientWidth-1:0] aw_client;
  logic [  AddrWidth-1:0] aw_addr;
  logic [            7:0] aw_len;
  logic                   w_valid;
  logic [           63:0] w_data;
  logic                   w_last;

  ovf_axi_wr #(
    .Cfg(Cfg)
  ) u_axi_wr (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .wr_req_valid_i   (wr_req_valid_i),
    .wr_req_i         (wr_req_i),
    .wr_req_ready_o   (wr_req_ready_o),
    .wr_beat_valid_i  (wr_beat_valid_i),
    .wr_beat_i        (wr_beat_i),
    .wr_beat_ready_o  (wr_beat_ready_o),
    .wr_resp_valid_o  (wr_resp_valid_o),
    .wr_resp_error_o  (wr_resp_error_o),
    .wr_outstanding_o (wr_outstanding_o),
    .chk_valid_o      (wr_chk_valid_o),
    .chk_client_o     (wr_chk_client_o),
    .chk_addr_o       (wr_chk_addr_o),
    .chk_last_o       (wr_chk_last_o),
    .chk_load_o       (wr_chk_load_o),
    .chk_next_valid_o (wr_chk_next_valid_o),
    .chk_next_client_o(wr_chk_next_client_o),
    .chk_next_addr_o  (wr_chk_next_addr_o),
    .chk_next_last_o  (wr_chk_next_last_o),
    .chk_ok_i         (wr_chk_ok_i),
    .aw_valid_o       (aw_valid),
    .aw_client_o      (aw_client),
    .aw_addr_o        (aw_addr),
    .aw_len_o         (aw_len),
    .aw_ready_i       (axi_rsp_i.aw_ready),
    .w_valid_o        (w_valid),
    .w_data_o         (w_data),
    .w_last_o         (w_last),
    .w_ready_i        (axi_rsp_i.w_ready),
    .b_valid_i        (b_valid),
    .b_client_i       (b_client),
    .b_error_i        (b_error)
  );

  // BUS REQUEST
  always_comb begin
    axi_req_o          = '0;

    axi_req_o.ar_valid = ar_valid;
    axi_req_o.ar.id    = IdWidth'(ar_client);
    axi_req_o.ar.addr  = BusAddrWidth'(ar_addr);
    axi_req_o.ar.len   = ar_len;
    axi_req_o.ar.size  = AxiSize64;
    axi_req_o.ar.burst = AxiBurstIncr;
    axi_req_o.ar.prot  = AxiProtData;

    axi_req_o.aw_valid = aw_valid;
    axi_req_o.aw.id    = IdWidth'(aw_client);
    axi_req_o.aw.addr  = BusAddrWidth'(aw_addr);
    axi_req_o.aw.len   = aw_len;
    axi_req_o.aw.size  = AxiSize64;
    axi_req_o.aw.burst = AxiBurstIncr;
    axi_req_o.aw.prot  = AxiProtData;

    axi_req_o.w_valid  = w_valid;
    axi_req_o.w.data   = w_data;
    axi_req_o.w.strb   = '1;
    axi_req_o.w.last   = w_last;

    axi_req_o.r_ready  = ready;
    axi_req_o.b_ready  = ready;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_r_id_built :
  assert property (axi_rsp_i.r_valid |-> 32'(axi_rsp_i.r.id) < Cfg.Clients);
  a_b_id_built :
  assert property (axi_rsp_i.b_valid |-> 32'(axi_rsp_i.b.id) < Cfg.Clients);
  a_ar_in_space :
  assert property (axi_req_o.ar_valid |->
    (BusAddrWidth >= AddrWidth) || ((ar_addr >> BusAddrWidth) == '0));
  a_aw_in_space :
  assert property (axi_req_o.aw_valid |->
    (BusAddrWidth >= AddrWidth) || ((aw_addr >> BusAddrWidth) == '0));
  a_ready_high :
  assert property (axi_req_o.r_ready && axi_req_o.b_ready);
`endif

endmodule
