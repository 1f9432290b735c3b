// Detection buffer of one client with load checks and the range fences.
module ovf_det_store
  import ovf_pkg::*;
  import ovf_gate_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                     clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                     rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                     clear_i,
  input  f32_t                     r_min_i,
  input  f32_t                     r_max_i,
  input  logic                     load_start_i,
  input  logic                     load_beat_valid_i,
  input  logic [             63:0] load_beat_i,
  input  logic                     load_error_i,
  output logic                     load_done_o,
  output logic [DetCountWidth-1:0] stored_o,
  output logic [DetCountWidth-1:0] rejected_o,
  output f32_t                     fences_o        [FencesPerClient],
  input  logic                     rd_en_i,
  input  logic [     DetWidth-1:0] rd_addr_i,
  output ovf_det_t                 rd_data_o
);

  localparam int unsigned Detections = Cfg.Detections;
  localparam int unsigned AddrBits   = $clog2(Detections);
  localparam int unsigned Fences     = Detections / FenceStride;
  localparam int unsigned FenceBits  = $clog2(FenceStride);
  localparam int unsigned FenceIndexBits = $clog2(FencesPerClient);

  // LOAD STATE
  logic                     second_beat_q;   // beat 1 of a detection is next
  logic                     error_q;         // list rejected, later beats ignored
  logic [     DetWidth-1:0] index_q;         // list index of the next detection
  logic [DetCountWidth-1:0] stored_q;
  logic [DetCountWidth-1:0] rejected_q;
  f32_t                     last_range_q;
  f32_t                     range_q;
  f32_t                     azimuth_q;
  logic                     first_ok_q;      // beat 0 passed its checks
  f32_t                     fences_q [FencesPerClient];

  logic                     write_q;
  logic [     AddrBits-1:0] write_addr_q;
  ovf_det_t                 write_data_q;

  // BEAT 0 CHECKS
  f32_t beat_range;
  f32_t beat_azimuth;
  f32_t beat_doppler;
  logic range_ok;
  logic azimuth_ok;
  logic order_ok;
  logic first_ok;
  logic accept;
  logic full;

  assign beat_range   = load_beat_i[31:0];
  assign beat_azimuth = load_beat_i[63:32];
  assign beat_doppler = load_beat_i[31:0];

  assign range_ok = f32_is_finite(beat_range) && !f32_is_nan(r_min_i) && !f32_is_nan(r_max_i)
                  && f32_le(r_min_i, beat_range) && f32_le(beat_range, r_max_i);
  assign azimuth_ok = f32_is_finite(beat_azimuth) && (beat_azimuth[30:0] <= F32Pi[30:0]);
  assign order_ok = (stored_q == '0) || f32_le(last_range_q, beat_range);
  assign first_ok = range_ok && azimuth_ok && order_ok;

  // BEAT 1 DECISION
  assign full   = stored_q >= DetCountWidth'(Detections);
  assign accept = first_ok_q && f32_is_finite(beat_doppler) && !full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_beat_q <= 1'b0;
      error_q       <= 1'b0;
      index_q       <= '0;
      stored_q      <= '0;
      rejected_q    <= '0;
      last_range_q  <= '0;
      range_q       <= '0;
      azimuth_q     <= '0;
      first_ok_q    <= 1'b0;
      write_q       <= 1'b0;
      write_addr_q  <= '0;
      write_data_q  <= '0;
      for (int f = 0; f < FencesPerClient; f++) begin
        fences_q[f] <= F32PosInf;
      end
    end else begin
      write_q <= 1'b0;

      if (clear_i || load_start_i) begin
        second_beat_q <= 1'b0;
        error_q       <= 1'b0;
        index_q       <= '0;
        stored_q      <= '0;
        rejected_q    <= '0;
        for (int f = 0; f < FencesPerClient; f++) begin
          fences_q[f] <= F32PosInf;
        end
      end else if (load_error_i) begin
        // The whole list counts as rejected, so nothing of it stays visible
        error_q  <= 1'b1;
        stored_q <= '0;
        for (int f = 0; f < FencesPerClient; f++) begin
          fences_q[f] <= F32PosInf;
        end
      end else if (load_beat_valid_i && !error_q) begin
        second_beat_q <= !second_beat_q;
        if (!second_beat_q) begin
          range_q    <= beat_range;
          azimuth_q  <= beat_azimuth;
          first_ok_q <= first_ok;
        end else begin
          index_q <= index_q + 1'b1;
          if (accept) begin
            write_q      <= 1'b1;
            write_addr_q <= AddrBits'(stored_q);
            write_data_q <= '{
              range:   range_q,
              azimuth: azimuth_q,
              doppler: beat_doppler,
              index:   index_q
            };
            stored_q     <= stored_q + 1'b1;
            last_range_q <= range_q;
            if (stored_q[FenceBits-1:0] == '0) begin
              fences_q[stored_q[FenceBits+:FenceIndexBits]] <= range_q;
            end
          end else begin
            rejected_q <= rejected_q + 1'b1;
          end
        end
      end
    end
  end

  assign stored_o    = stored_q;
  assign rejected_o  = rejected_q;
  assign fences_o    = fences_q;
  assign load_done_o = !load_beat_valid_i && !write_q;

  // BUFFER
  // Loads and association reads never overlap, so a write simply wins.
  logic                 ram_req;
  logic [AddrBits-1:0]  ram_addr;
  logic [$bits(ovf_det_t)-1:0] ram_rdata;

  assign ram_req  = write_q || rd_en_i;
  assign ram_addr = write_q ? write_addr_q : AddrBits'(rd_addr_i);

  ovf_sram_1p #(
    .Depth (Detections),
    .Width ($bits(ovf_det_t))
  ) u_buffer (
    .clk_i   (clk_i),
    .req_i   (ram_req),
    .we_i    (write_q),
    .addr_i  (ram_addr),
    .wdata_i (write_data_q),
    .wmask_i ('1),
    .rdata_o (ram_rdata)
  );

  assign rd_data_o = ovf_det_t'(ram_rdata);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_no_read_during_write: assert property (!(write_q && rd_en_i));
  if (Detections < (1 << DetWidth)) begin : g_read_range
    a_read_in_range: assert property (rd_en_i |-> rd_addr_i < DetWidth'(Detections));
  end
  a_stored_bound: assert property (stored_q <= DetCountWidth'(Detections));
  a_fences_sorted: assert property (!error_q && stored_q != '0 |-> f32_le(fences_q[0], last_range_q));
  if (Fences < FencesPerClient) begin : g_unused_fences
    a_unused_fences: assert property (fences_q[Fences] == F32PosInf);
  end
  a_beat_known: assert property (load_beat_valid_i |-> !$isunknown(load_beat_i));
`endif

endmodule
