// Three-level loop nest that hands out the segments of one buffer of a pass.
module ovf_rdp_addr
  import ovf_rdp_pkg::*;
(
  input  logic                            clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                            rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                            clear_i,
  input  logic                            start_i,
  input  logic                            stop_i,
  input  logic         [   AddrWidth-1:0] base_i,
  input  logic         [   AddrWidth-1:0] inner_step_i,
  input  logic         [   AddrWidth-1:0] middle_step_i,
  input  logic         [   AddrWidth-1:0] outer_step_i,
  input  logic         [  ChirpWidth-1:0] inner_count_i,   // 1 or more
  input  logic         [  ChirpWidth-1:0] middle_count_i,
  input  logic         [  ChirpWidth-1:0] outer_count_i,
  input  logic         [SegBeatWidth-1:0] beats_i,
  input  logic         [             1:0] kind_i,
  output logic                            seg_valid_o,
  output rdp_segment_t                    seg_o,
  input  logic                            seg_ready_i,
  output logic                            busy_o
);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [ChirpWidth-1:0] count_t;

  // WALK SETTINGS
  addr_t                     inner_step_q;
  addr_t                     middle_step_q;
  addr_t                     outer_step_q;
  count_t                    inner_last_q;
  count_t                    middle_last_q;
  count_t                    outer_last_q;
  logic   [SegBeatWidth-1:0] beats_q;
  logic   [             1:0] kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inner_step_q  <= '0;
      middle_step_q <= '0;
      outer_step_q  <= '0;
      inner_last_q  <= '0;
      middle_last_q <= '0;
      outer_last_q  <= '0;
      beats_q       <= '0;
      kind_q        <= '0;
    end else if (start_i) begin
      inner_step_q  <= inner_step_i;
      middle_step_q <= middle_step_i;
      outer_step_q  <= outer_step_i;
      inner_last_q  <= inner_count_i - 1'b1;
      middle_last_q <= middle_count_i - 1'b1;
      outer_last_q  <= outer_count_i - 1'b1;
      beats_q       <= beats_i;
      kind_q        <= kind_i;
    end
  end

  // LOOP NEST
  // pending_q: addr_q holds a segment not yet handed out. valid_q: it is
  // offered. A stop holds back the next offer but never withdraws one.
  logic   pending_q;
  logic   valid_q;
  addr_t  addr_q;
  addr_t  middle_base_q;
  addr_t  outer_base_q;
  count_t inner_q;
  count_t middle_q;
  count_t outer_q;

  logic   fire;
  logic   inner_end;
  logic   middle_end;
  logic   outer_end;
  addr_t  inner_next;
  addr_t  middle_next;
  addr_t  outer_next;

  assign fire        = valid_q && seg_ready_i;
  assign inner_end   = inner_q == inner_last_q;
  assign middle_end  = middle_q == middle_last_q;
  assign outer_end   = outer_q == outer_last_q;
  assign inner_next  = addr_q + inner_step_q;
  assign middle_next = middle_base_q + middle_step_q;
  assign outer_next  = outer_base_q + outer_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= 1'b0;
      valid_q       <= 1'b0;
      addr_q        <= '0;
      middle_base_q <= '0;
      outer_base_q  <= '0;
      inner_q       <= '0;
      middle_q      <= '0;
      outer_q       <= '0;
    end else if (clear_i) begin
      pending_q <= 1'b0;
      valid_q   <= 1'b0;
    end else if (start_i) begin
      pending_q     <= 1'b1;
      valid_q       <= !stop_i;
      addr_q        <= base_i;
      middle_base_q <= base_i;
      outer_base_q  <= base_i;
      inner_q       <= '0;
      middle_q      <= '0;
      outer_q       <= '0;
    end else if (fire) begin
      valid_q <= 1'b0;
      if (inner_end && middle_end && outer_end) begin
        pending_q <= 1'b0;
      end else begin
        valid_q <= !stop_i;
        if (!inner_end) begin
          addr_q  <= inner_next;
          inner_q <= inner_q + 1'b1;
        end else if (!middle_end) begin
          addr_q        <= middle_next;
          middle_base_q <= middle_next;
          inner_q       <= '0;
          middle_q      <= middle_q + 1'b1;
        end else begin
          addr_q        <= outer_next;
          middle_base_q <= outer_next;
          outer_base_q  <= outer_next;
          inner_q       <= '0;
          middle_q      <= '0;
          outer_q       <= outer_q + 1'b1;
        end
      end
    end else if (pending_q && !valid_q && !stop_i) begin
      valid_q <= 1'b1;
    end
  end

  assign seg_valid_o = valid_q;
  assign seg_o       = '{addr: addr_q, beats: beats_q, kind: kind_q};
  assign busy_o      = pending_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic         held_q;  // offered and not taken in the previous cycle
  logic         stop_past_q;
  rdp_segment_t seg_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      stop_past_q <= 1'b0;
      seg_past_q  <= '0;
    end else begin
      held_q      <= seg_valid_o && !seg_ready_i && !clear_i;
      stop_past_q <= stop_i;
      seg_past_q  <= seg_o;
    end
  end

  a_seg_held :
  assert property (held_q |-> seg_valid_o && seg_o == seg_past_q);
  a_no_offer_stopped :
  assert property (seg_valid_o && !held_q |-> !stop_past_q);
  a_valid_pending :
  assert property (seg_valid_o |-> pending_q);
  a_start_idle :
  assert property (start_i |-> !pending_q);
  a_counts_nonzero :
  assert property (start_i |-> inner_count_i != '0 && middle_count_i != '0
                              && outer_count_i != '0 && beats_i != '0);
  a_aligned :
  assert property (seg_valid_o |-> seg_o.addr[2:0] == '0);
  // The next segment follows a taken one with no gap unless a stop holds it
  a_back_to_back :
  assert property (fire && !(inner_end && middle_end && outer_end) && !stop_i && !clear_i
                   |=> seg_valid_o);
`endif

endmodule
