// Deficit round robin over the clients' engine steps, counted in engine cycles.
module ovf_sched
  import ovf_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                             clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                             rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic          [            15:0] quantum_i,
  input  logic          [             3:0] weight_i       [Cfg.Clients],
  input  logic          [ Cfg.Clients-1:0] has_work_i,
  input  logic          [ Cfg.Clients-1:0] client_clear_i,
  input  logic          [ Cfg.Clients-1:0] step_valid_i,
  input  ovf_step_req_t                    step_req_i     [Cfg.Clients],
  output logic          [ Cfg.Clients-1:0] step_grant_o,
  output logic          [ Cfg.Clients-1:0] step_done_o,
  output ovf_step_rsp_t                    step_rsp_o,
  output logic                             eng_valid_o,
  output ovf_step_req_t                    eng_req_o,
  input  logic                             eng_ready_i,
  output logic                             eng_accept_o,
  input  logic                             fin_drain_i,
  input  logic                             list_busy_i,
  input  logic                             eng_done_i,
  input  ovf_step_rsp_t                    eng_rsp_i,
  output logic          [CounterWidth-1:0] engine_cycles_o[Cfg.Clients]
);

  localparam int unsigned Clients = Cfg.Clients;
  localparam int unsigned GainWidth = 20;
  localparam int unsigned DeficitWidth = GainWidth + 2;

  // A frame control presents the next step of a pass one cycle after the
  // last one ends, but needs up to six cycles at a pass change, so the turn
  // is kept for this many idle cycles before it passes on.
  localparam int unsigned TurnGapCycles = 8;
  localparam int unsigned GapWidth = $clog2(TurnGapCycles + 1);

  typedef logic signed [DeficitWidth-1:0] deficit_t;

  typedef enum logic [1:0] {
    SchedPick,
    SchedIssue,
    SchedRun
  } sched_state_e;

  sched_state_e                    state_q;
  logic         [ ClientWidth-1:0] turn_q;
  logic         [    GapWidth-1:0] gap_q;
  deficit_t                        deficit_q     [Clients];
  deficit_t                        deficit_d     [Clients];
  deficit_t                        gain_q        [Clients];
  logic         [CounterWidth-1:0] cycles_q      [Clients];

  logic                            pick_valid;
  logic         [ ClientWidth-1:0] pick;
  logic                            holder_ready;
  logic                            holder_credit;
  logic                            turn_over;

  // GAIN PER TURN
  // Registered because the product feeds the deficit adders. Zero weight or
  // quantum is refused by the registers, and a gain of at least one keeps
  // every client moving if it ever happens.
  for (genvar c = 0; c < Clients; c++) begin : g_gain
    logic [GainWidth-1:0] product;

    assign product = GainWidth'(weight_i[c]) * GainWidth'(quantum_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gain_q[c] <= deficit_t'(1);
      end else begin
        gain_q[c] <= (product == '0) ? deficit_t'(1) : deficit_t'(product);
      end
    end
  end

  // NEXT TURN
  // Round robin from the client after the last holder. A client without a
  // ready step is passed over and so gives up its turn.
  always_comb begin
    pick_valid = 1'b0;
    pick       = turn_q;
    for (int offset = Clients; offset >= 1; offset--) begin
      int unsigned candidate;
      candidate = int'(turn_q) + offset;
      if (candidate >= Clients) begin
        candidate = candidate - Clients;
      end
      if (step_valid_i[candidate]) begin
        pick_valid = 1'b1;
        pick       = ClientWidth'(candidate);
      end
    end
  end

  // Turn holder as an index sized for the client arrays of this build
  localparam int unsigned TurnIndexWidth = (Clients > 1) ? $clog2(Clients) : 1;
  logic [TurnIndexWidth-1:0] turn_index;

  assign turn_index    = TurnIndexWidth'(turn_q);
  assign holder_ready  = step_valid_i[turn_index];
  assign holder_credit = deficit_q[turn_index] > 0;
  assign turn_over     = (state_q == SchedIssue)
                       && (!holder_credit || (!holder_ready && gap_q == GapWidth'(TurnGapCycles)));

  // ENGINE START HOLD
  // A step other than BIRTH starts only once the finish phase of the last
  // one has drained, so that it is never charged for the drain. A BIRTH may
  // start beside the drain, because its slot is free and not the one being
  // drained, and it asks for its own finish only at its end, long after the
  // drain has had its port cycles. An ASSOC step also waits until the gate
  // unit has written the last GATE list, because its matching reads the list
  // store from the accept on.
  logic start_beside;
  logic eng_hold;

  assign start_beside = eng_req_o.kind == StepBirth;
  assign eng_hold     = (fin_drain_i && !start_beside) || (list_busy_i && eng_req_o.kind == StepAssoc);
  assign eng_accept_o = eng_valid_o && eng_ready_i;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SchedPick;
      turn_q  <= ClientWidth'(Clients - 1);
      gap_q   <= '0;
    end else begin
      unique case (state_q)
        SchedPick: begin
          gap_q <= '0;
          if (pick_valid) begin
            turn_q  <= pick;
            state_q <= SchedIssue;
          end
        end
        SchedIssue: begin
          if (turn_over) begin
            state_q <= SchedPick;
          end else if (holder_ready && eng_ready_i && !eng_hold) begin
            state_q <= SchedRun;
          end else if (!holder_ready) begin
            gap_q <= gap_q + 1'b1;
          end
        end
        SchedRun: begin
          gap_q <= '0;
          if (eng_done_i) begin
            state_q <= SchedIssue;
          end
        end
        default: state_q <= SchedPick;
      endcase
    end
  end

  // DEFICITS
  // The cap applies to every client that does not hold a turn, which is the
  // same as capping at the moment a turn is given up.
  for (genvar c = 0; c < Clients; c++) begin : g_deficit
    logic holding;

    assign holding = (state_q != SchedPick) && (turn_q == ClientWidth'(c));

    always_comb begin
      deficit_t value;
      value = deficit_q[c];
      if (!holding && value > gain_q[c]) begin
        value = gain_q[c];
      end
      if (state_q == SchedPick && pick_valid && pick == ClientWidth'(c)) begin
        value = value + gain_q[c];
      end
      if (state_q == SchedRun && eng_done_i && holding) begin
        value = value - deficit_t'(eng_rsp_i.cycles);
      end
      if (!has_work_i[c] || client_clear_i[c]) begin
        value = '0;
      end
      deficit_d[c] = value;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        deficit_q[c] <= '0;
      end else begin
        deficit_q[c] <= deficit_d[c];
      end
    end

    // Engine cycles used
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cycles_q[c] <= '0;
      end else if (state_q == SchedRun && eng_done_i && holding) begin
        cycles_q[c] <= cycles_q[c] + CounterWidth'(eng_rsp_i.cycles);
      end
    end

    assign engine_cycles_o[c] = cycles_q[c];
    assign step_grant_o[c]    = holding && eng_valid_o && eng_ready_i;
    assign step_done_o[c]     = holding && (state_q == SchedRun) && eng_done_i;
  end

  // ENGINE PORT
  assign eng_valid_o = (state_q == SchedIssue) && holder_credit && holder_ready && !eng_hold;
  assign eng_req_o   = step_req_i[turn_index];
  assign step_rsp_o  = eng_rsp_i;

  // ASSERTIONS
  // The formal harness reads the same properties as immediate assertions,
  // because the proof front end takes no sequences. The proof front end
  // defines SYNTHESIS, so the wait counter stays outside the guards and is
  // removed by synthesis for want of a load.
  localparam int signed LowestDeficit = -(1 << StepCycleWidth);

  logic [ClientWidth:0] waited_q     [Clients];  // other turns begun while ready
  logic                 issue_credit;

  assign issue_credit = (state_q == SchedIssue) && holder_credit;

  for (genvar c = 0; c < Clients; c++) begin : g_waited
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q[c] <= '0;
      end else if (!step_valid_i[c] || (state_q == SchedPick && pick_valid && pick == ClientWidth'(c))) begin
        waited_q[c] <= '0;
      end else if (state_q == SchedPick && pick_valid) begin
        waited_q[c] <= waited_q[c] + 1'b1;
      end
    end

`ifdef FORMAL
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        assert (waited_q[c] <= (ClientWidth + 1)'(Clients - 1));
        assert (deficit_q[c] > deficit_t'(LowestDeficit));
      end
    end
`elsif SYNTHESIS
`else
    turn_bound_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) waited_q[c] <= (ClientWidth + 1)'(Clients - 1))
    else $error("client %0d passed over for more than Clients-1 turns", c);

    deficit_floor_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) deficit_q[c] > deficit_t'(LowestDeficit))
    else $error("client %0d deficit below one step", c);

    // $past is shared between generate iterations in Verilator 5.052, so the
    // previous request is kept in explicit registers.
    logic          waiting_q;
    ovf_step_req_t request;
    ovf_step_req_t request_q;

    assign request = step_req_i[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q <= 1'b0;
      end else begin
        waiting_q <= step_valid_i[c] && !step_grant_o[c];
      end
    end

    always_ff @(posedge clk_i) begin
      request_q <= request;
    end

    // A client may withdraw a step that was not granted when its frame ends
    step_req_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     waiting_q && step_valid_i[c] |-> request == request_q)
    else $error("client %0d changed a step it still requests", c);
`endif
  end

`ifdef FORMAL
  logic                   offer_left_q;  // offered and not taken in the last cycle
  logic [ClientWidth-1:0] offer_turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_left_q <= 1'b0;
      offer_turn_q <= '0;
    end else begin
      offer_left_q <= eng_valid_o && !eng_ready_i;
      offer_turn_q <= turn_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!offer_left_q || (turn_q == offer_turn_q && (eng_valid_o || !holder_ready || eng_hold)));
      assert (!eng_valid_o || holder_credit);
      assert (!(state_q == SchedIssue && !holder_credit) || turn_over);
      assert (!(issue_credit && holder_ready && !eng_hold) || eng_valid_o);
      assert (!eng_done_i || state_q == SchedRun);
      assert ((step_grant_o & (step_grant_o - 1'b1)) == '0);
    end
  end
`elsif SYNTHESIS
`else
  spent_turn_ends_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_valid_o |-> holder_credit)
  else $error("step issued without credit");

  no_credit_no_turn_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == SchedIssue && !holder_credit |-> turn_over)
  else $error("turn kept after its deficit was spent");

  ready_with_credit_runs_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_credit && holder_ready && !eng_hold |-> eng_valid_o)
  else $error("ready holder with credit not issued");

  // A step offered to the engine and not taken is dropped when its client
  // withdraws it or the start hold rises. After a withdrawal the turn passes
  // on as for a holder without a step.
  eng_valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   eng_valid_o && !eng_ready_i
                   |=> $stable(turn_q) && ((eng_valid_o && $stable(eng_req_o)) || !holder_ready || eng_hold))
  else $error("engine request dropped before it was taken");

  done_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_done_i |-> state_q == SchedRun)
  else $error("engine done without a step");

  one_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(step_grant_o))
  else $error("two steps granted at once");
`endif

endmodule
