// Per-slot live, matched, PREDICT and near-list flags of the gate unit.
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
  input  ovf_partition_t              partition_i    [Cfg.Clients],
  input  logic [     Cfg.Clients-1:0] client_clear_i,
  input  logic [     Cfg.Clients-1:0] assoc_start_i,
  input  logic                        predict_end_i,
  input  logic [       SlotWidth-1:0] predict_slot_i,
  input  logic                        npd_i,
  input  logic                        below_rmin_i,
  input  logic [       SlotWidth-1:0] slot_i,
  input  logic                        gate_end_i,
  input  logic                        hit_i,
  input  logic                        pick_end_i,
  input  logic                        scan_end_i,
  output logic [      Cfg.Tracks-1:0] list_valid_o,
  output logic [      Cfg.Tracks-1:0] live_o,
  output logic [      Cfg.Tracks-1:0] matched_o,
  output logic [      Cfg.Tracks-1:0] npd_o,
  output logic [      Cfg.Tracks-1:0] below_rmin_o
);

  localparam int unsigned Clients  = Cfg.Clients;
  localparam int unsigned Tracks   = Cfg.Tracks;
  localparam int unsigned SlotBits = (Tracks > 1) ? $clog2(Tracks) : 1;

  logic [SlotBits-1:0] slot;
  logic [SlotBits-1:0] predict_slot;

  assign slot         = slot_i[SlotBits-1:0];
  assign predict_slot = predict_slot_i[SlotBits-1:0];

  // Slots stay below Tracks, so these bits are zero in small builds
  if (SlotBits < SlotWidth) begin : g_upper_slot
    logic [2*(SlotWidth-SlotBits)-1:0] unused_slot;

    assign unused_slot = {slot_i[SlotWidth-1:SlotBits], predict_slot_i[SlotWidth-1:SlotBits]};
  end

  // PARTITION MASKS
  logic [Tracks-1:0] part_mask [Clients];
  logic [Tracks-1:0] clear_mask;
  logic [Tracks-1:0] assoc_mask;

  // Slots from first to last, built from two thermometer codes
  for (genvar c = 0; c < Clients; c++) begin : g_part_mask
    logic [Tracks:0] from_first;
    logic [Tracks:0] to_last;

    assign from_first   = ~((Tracks + 1)'(1) << partition_i[c].first) + 1'b1;
    assign to_last      = ((Tracks + 1)'(2) << partition_i[c].last) - 1'b1;
    assign part_mask[c] = Tracks'(from_first & to_last);
  end

  always_comb begin
    clear_mask = '0;
    assoc_mask = '0;
    for (int c = 0; c < Clients; c++) begin
      if (client_clear_i[c]) begin
        clear_mask |= part_mask[c];
      end
      if (assoc_start_i[c]) begin
        assoc_mask |= part_mask[c];
      end
    end
  end

  // SLOT FLAGS
  logic [Tracks-1:0] live_q;
  logic [Tracks-1:0] matched_q;
  logic [Tracks-1:0] npd_q;
  logic [Tracks-1:0] below_q;
  logic [Tracks-1:0] live_next;
  logic [Tracks-1:0] matched_next;

  always_comb begin
    live_next    = live_q;
    matched_next = matched_q & ~assoc_mask;
    if (predict_end_i) begin
      live_next[predict_slot]    = !npd_i && !below_rmin_i;
      matched_next[predict_slot] = 1'b0;
    end
    if (gate_end_i) begin
      live_next[slot] = hit_i;
    end
    if (pick_end_i) begin
      live_next[slot]    = 1'b0;
      matched_next[slot] = 1'b1;
    end
    live_next    &= ~clear_mask;
    matched_next &= ~clear_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= '0;
      matched_q <= '0;
      npd_q     <= '0;
      below_q   <= '0;
    end else begin
      live_q    <= live_next;
      matched_q <= matched_next;
      if (predict_end_i) begin
        npd_q[predict_slot]   <= npd_i;
        below_q[predict_slot] <= below_rmin_i;
      end
      if (clear_mask != '0) begin
        npd_q   <= npd_q & ~clear_mask;
        below_q <= below_q & ~clear_mask;
      end
    end
  end

  // A list holds the K nearest once a scan of this association has ended
  logic [Tracks-1:0] list_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q <= '0;
    end else begin
      for (int s = 0; s < Tracks; s++) begin
        if ((predict_end_i && predict_slot == SlotBits'(s)) || assoc_mask[s] || clear_mask[s]) begin
          list_valid_q[s] <= 1'b0;
        end else if (scan_end_i && slot == SlotBits'(s)) begin
          list_valid_q[s] <= 1'b1;
        end
      end
    end
  end

  assign list_valid_o = list_valid_q;
  assign live_o       = live_q;
  assign matched_o    = matched_q;
  assign npd_o        = npd_q;
  assign below_rmin_o = below_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_matched_one_to_one: assert property (pick_end_i |-> !matched_q[slot]);
  a_live_not_flagged: assert property ((live_q & (npd_q | below_q)) == '0);
  a_one_step_end: assert property (!(gate_end_i && pick_end_i));
`endif

endmodule
