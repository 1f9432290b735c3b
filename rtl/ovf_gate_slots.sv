// Per-slot PREDICT results of the gate unit.
module ovf_gate_slots
  import ovf_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                        clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                        predict_end_i,
  input  logic [       SlotWidth-1:0] predict_slot_i,
  input  logic                        npd_i,
  input  logic                        below_rmin_i,
  output logic [      Cfg.Tracks-1:0] live_o,
  output logic [      Cfg.Tracks-1:0] npd_o,
  output logic [      Cfg.Tracks-1:0] below_rmin_o
);

  localparam int unsigned Tracks   = Cfg.Tracks;
  localparam int unsigned SlotBits = (Tracks > 1) ? $clog2(Tracks) : 1;

  logic [SlotBits-1:0] slot;

  assign slot = predict_slot_i[SlotBits-1:0];

  // Slots stay below Tracks, so these bits are zero in small builds
  if (SlotBits < SlotWidth) begin : g_upper_slot
    logic [SlotWidth-SlotBits-1:0] unused_slot;

    assign unused_slot = predict_slot_i[SlotWidth-1:SlotBits];
  end

  // Every slot a pass visits was predicted in the same frame, so bits of
  // slots that were cleared or reassigned are never read.
  logic [Tracks-1:0] npd_q;
  logic [Tracks-1:0] below_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      npd_q   <= '0;
      below_q <= '0;
    end else if (predict_end_i) begin
      npd_q[slot]   <= npd_i;
      below_q[slot] <= below_rmin_i;
    end
  end

  assign live_o       = ~(npd_q | below_q);
  assign npd_o        = npd_q;
  assign below_rmin_o = below_q;

endmodule
