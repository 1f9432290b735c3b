// Round-robin arbiter whose priority rotates past each accepted grant.
module ovf_rr_arb #(
  parameter int unsigned Count      = 4,
  parameter int unsigned IndexWidth = (Count > 1) ? $clog2(Count) : 1
) (
  input  logic                  clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic [     Count-1:0] req_i,
  input  logic                  accept_i,  // the grant was taken this cycle
  output logic                  valid_o,
  output logic [IndexWidth-1:0] index_o,
  output logic [     Count-1:0] grant_o
);

  logic [     Count-1:0] after_mask;  // requesters after the last grant
  logic [IndexWidth-1:0] last_q;
  logic                  after_valid;
  logic [IndexWidth-1:0] after_index;
  logic                  any_valid;
  logic [IndexWidth-1:0] any_index;

  // PRIORITY
  always_comb begin
    for (int unsigned i = 0; i < Count; i++) begin
      after_mask[i] = (IndexWidth'(i) > last_q);
    end
  end

  ovf_prio_enc #(
    .Width     (Count),
    .IndexWidth(IndexWidth)
  ) u_after (
    .bits_i (req_i),
    .mask_i (after_mask),
    .valid_o(after_valid),
    .index_o(after_index)
  );

  ovf_prio_enc #(
    .Width     (Count),
    .IndexWidth(IndexWidth)
  ) u_any (
    .bits_i (req_i),
    .mask_i ({Count{1'b1}}),
    .valid_o(any_valid),
    .index_o(any_index)
  );

  assign valid_o = any_valid;
  assign index_o = after_valid ? after_index : any_index;

  always_comb begin
    grant_o = '0;
    grant_o[index_o] = valid_o;
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= IndexWidth'(Count - 1);
    end else if (accept_i && valid_o) begin
      last_q <= index_o;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_grant_requested :
  assert property (valid_o |-> req_i[index_o]);
  a_accept_needs_grant :
  assert property (accept_i |-> valid_o);
  a_grant_onehot :
  assert property ($onehot0(grant_o));
`endif

endmodule
