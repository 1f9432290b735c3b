// Lowest stored detection without a holder, two cycles behind.
module ovf_gate_birth
  import ovf_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic [    Cfg.Detections-1:0] held_i,
  input  logic [     DetCountWidth-1:0] stored_i,
  output logic                          valid_o,
  output logic [          DetWidth-1:0] next_o
);

  localparam int unsigned Detections = Cfg.Detections;
  localparam int unsigned GroupSize  = 32;
  localparam int unsigned Groups     = (Detections + GroupSize - 1) / GroupSize;
  localparam int unsigned Padded     = Groups * GroupSize;
  localparam int unsigned LowBits    = $clog2(GroupSize);
  localparam int unsigned GroupBits  = $clog2(Groups);

  // STAGE 1: LOWEST CANDIDATE PER GROUP
  logic [ Groups-1:0] group_valid;
  logic [LowBits-1:0] group_index [Groups];
  logic [ Groups-1:0] group_valid_q;
  logic [LowBits-1:0] group_index_q [Groups];

  logic [DetCountWidth-1:0] stored_q;
  logic [       Padded-1:0] candidates;

  // The count is compared with the lowest unheld entry instead of masking
  // the vector, and it is registered beside the group results so that both
  // come from the same cycle. The last group of a build whose count is not a
  // multiple of 32 is padded with entries that are never candidates.
  assign candidates = Padded'(~held_i);

  for (genvar g = 0; g < Groups; g++) begin : g_group
    ovf_prio_enc #(
      .Width (GroupSize)
    ) u_enc (
      .bits_i  (candidates[g*GroupSize+:GroupSize]),
      .mask_i  ('1),
      .valid_o (group_valid[g]),
      .index_o (group_index[g])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= '0;
      group_index_q <= '{default: '0};
      stored_q      <= '0;
    end else begin
      group_valid_q <= group_valid;
      group_index_q <= group_index;
      stored_q      <= stored_i;
    end
  end

  // STAGE 2: LOWEST GROUP
  logic                 any_valid;
  logic [GroupBits-1:0] group;

  ovf_prio_enc #(
    .Width (Groups)
  ) u_group_enc (
    .bits_i  (group_valid_q),
    .mask_i  ('1),
    .valid_o (any_valid),
    .index_o (group)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      next_o  <= '0;
    end else begin
      valid_o <= any_valid && (DetCountWidth'({group, group_index_q[group]}) < stored_q);
      next_o  <= DetWidth'({group, group_index_q[group]});
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  localparam int unsigned AddrBits = $clog2(Detections);

  // Inputs of two edges back, reset to a state without candidates
  logic [   Detections-1:0] held_past_q   [2];
  logic [DetCountWidth-1:0] stored_past_q [2];
  logic [   Detections-1:0] below_result;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_past_q   <= '{default: '1};
      stored_past_q <= '{default: '0};
    end else begin
      held_past_q   <= '{held_i, held_past_q[0]};
      stored_past_q <= '{stored_i, stored_past_q[0]};
    end
  end

  // Entries below the result, or below the count when there is none
  always_comb begin
    for (int unsigned i = 0; i < Detections; i++) begin
      below_result[i] = valid_o ? (i < 32'(next_o)) : (i < 32'(stored_past_q[1]));
    end
  end

  a_result_stored: assert property (valid_o |-> 32'(next_o) < 32'(stored_past_q[1]));
  a_result_free: assert property (valid_o |-> !held_past_q[1][AddrBits'(next_o)]);
  a_result_lowest: assert property ((held_past_q[1] | ~below_result) == '1);
`endif

endmodule
