// Run phases of one client's frame: the passes and the steps they request.
module ovf_frame_run
  import ovf_pkg::*;
#(
  parameter ovf_cfg_t    Cfg         = OvfDefaultCfg,
  parameter int unsigned ClientIndex = 0
) (
  input logic           clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic           rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // Only the slot range of the partition is read
  /* verilator lint_off UNUSEDSIGNAL */
  input ovf_partition_t partition_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Frame start and end
  input  logic           promote_i,
  input  ovf_frame_ctx_t next_ctx_i,
  input  logic           reset_idle_i,
  input  logic           fault_i,
  input  logic           load_done_i,
  input  logic           load_fault_i,
  input  logic           drain_valid_i,
  input  logic           release_i,
  output logic           run_valid_o,
  output logic           run_ended_o,
  output logic           list_in_use_o,
  output logic           end_enter_o,
  output logic           birth_done_o,
  output logic           birth_end_o,
  output logic [31:0]    charge_o,
  output ovf_frame_ctx_t ctx_o,

  // Steps
  output logic          step_valid_o,
  output ovf_step_req_t step_req_o,
  input  logic          step_grant_i,
  input  logic          step_done_i,
  // The slot bits of the gate unit carry the PREDICT and GATE results
  /* verilator lint_off UNUSEDSIGNAL */
  input  ovf_step_rsp_t step_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot and association state
  input  logic [Cfg.Tracks-1:0]    slot_valid_i,
  input  logic [Cfg.Tracks-1:0]    slot_live_i,
  input  logic [Cfg.Tracks-1:0]    slot_matched_i,
  input  logic [Cfg.Tracks-1:0]    slot_npd_i,
  input  logic [Cfg.Tracks-1:0]    slot_below_rmin_i,
  output logic                     assoc_start_o,
  input  logic                     birth_next_valid_i,
  input  logic [     DetWidth-1:0] birth_next_i,
  input  logic [DetCountWidth-1:0] det_stored_i,
  input  logic                     free_valid_i,
  input  logic [    SlotWidth-1:0] free_slot_i,

  // Output records
  output logic out_start_o,
  input  logic out_room_i
);

  localparam int unsigned Tracks = Cfg.Tracks;
  localparam int unsigned SlotIndexWidth = $clog2(Cfg.Tracks);

  // The gate unit marks a born detection when its step starts and updates
  // its birth candidate two cycles later, so BIRTH decisions wait this long
  // after a grant. Slot bits are registered once and need no wait.
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleWidth = 2;

  localparam logic [ClientWidth-1:0] Client = ClientWidth'(ClientIndex);

  typedef enum logic [3:0] {
    RunIdle,
    RunSetup,
    RunPredict,
    RunLoadWait,
    RunGate,
    RunAssoc,
    RunOutWait,
    RunUpdate,
    RunBirth,
    RunEnd
  } run_phase_e;

  typedef enum logic [2:0] {
    SeekSettle,
    SeekWalk,
    SeekDecide,
    SeekRequest,
    SeekRun
  } seek_e;

  // RUNNING FRAME
  logic                                 run_valid_q;
  run_phase_e                           run_phase_q;
  seek_e                                seek_q;
  ovf_frame_ctx_t                       run_ctx_q;
  logic            [              31:0] charge_q;
  logic            [   SettleWidth-1:0] settle_q;
  logic            [       SlotWidth:0] cursor_q;
  logic                                 again_q;
  ovf_step_req_t                        step_q;
  logic                                 assoc_more_q;  // free tracks are left
  logic                                 rescan_q;      // a truncated list waits for its rescan
  logic            [     SlotWidth-1:0] rescan_slot_q;
  logic                                 birth_end_q;

  // Slot walk
  logic                                 walk_start;
  logic                                 walk_prefetch;
  logic                                 walk_ready;
  logic                                 walk_ready_q;
  logic            [        Tracks-1:0] walk_bits;
  logic                                 walk_valid;
  logic                                 walk_found;
  logic            [     SlotWidth-1:0] walk_slot;
  logic            [SlotIndexWidth-1:0] walk_index;

  // Decisions
  logic                                 budget_over;
  logic                                 end_now;
  logic                                 end_enter;
  logic                                 between_steps;
  logic                                 in_step;
  logic                                 step_end;
  logic                                 birth_done;

  // SLOT WALK
  ovf_frame_walk #(
    .Cfg(Cfg)
  ) u_walk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .first_i (partition_i.first),
    .last_i  (partition_i.last),
    .start_i (walk_start),
    .cursor_i(cursor_q),
    .bits_i  (walk_bits),
    .valid_o (walk_valid),
    .found_o (walk_found),
    .slot_o  (walk_slot)
  );

  // RUN PHASES
  assign budget_over = run_ctx_q.desc.budget != '0 && charge_q > run_ctx_q.desc.budget;
  assign end_now = !reset_idle_i || fault_i || load_fault_i || budget_over;
  assign in_step = run_valid_q && seek_q inside {SeekRequest, SeekRun};
  assign step_end = seek_q == SeekRun && step_done_i;

  // A frame is at its step boundary from a step's end until the next grant,
  // so an early end withdraws a request that waits for its turn. A grant in
  // the cycle of the end wins, and the frame ends after that step.
  assign between_steps = seek_q != SeekRun && !(seek_q == SeekRequest && step_grant_i);
  assign end_enter   = run_valid_q && end_now
                    && (run_phase_q inside {RunLoadWait, RunOutWait}
                        || (between_steps
                            && run_phase_q inside {RunSetup, RunPredict, RunGate, RunAssoc,
                                                   RunUpdate, RunBirth}));

  assign walk_index = walk_slot[SlotIndexWidth-1:0];

  // Slots each pass walks over
  always_comb begin
    unique case (run_phase_q)
      RunGate:          walk_bits = slot_live_i & slot_valid_i;
      default:          walk_bits = slot_valid_i;
    endcase
  end

  // The walk for the next slot of a pass runs while the current step does,
  // so a pass moves on one cycle after each step. The slot bits above the
  // cursor stay as they are during a step of this client, because a step
  // changes the bits of its own slot only.
  assign walk_prefetch = seek_q == SeekRequest && step_grant_i
                      && run_phase_q inside {RunSetup, RunPredict, RunGate, RunUpdate};
  assign walk_start = run_valid_q && (walk_prefetch
                   || (seek_q == SeekSettle && settle_q == '0 && !again_q
                       && run_phase_q inside {RunPredict, RunGate, RunUpdate}));
  assign walk_ready = walk_valid || walk_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_ready_q <= 1'b0;
    end else if (walk_start) begin
      walk_ready_q <= 1'b0;
    end else if (walk_valid) begin
      walk_ready_q <= 1'b1;
    end
  end

  assign birth_done = seek_q == SeekDecide && run_phase_q == RunBirth
                   && !end_now && (birth_end_q || !birth_next_valid_i || !free_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q    <= 1'b0;
      run_phase_q    <= RunIdle;
      seek_q         <= SeekDecide;
      run_ctx_q      <= '0;
      charge_q       <= '0;
      settle_q       <= '0;
      cursor_q       <= '0;
      again_q        <= 1'b0;
      step_q         <= '0;
      assoc_more_q   <= 1'b0;
      rescan_q       <= 1'b0;
      rescan_slot_q  <= '0;
      birth_end_q    <= 1'b0;
    end else begin
      // Step handshake and charge, common to every pass
      if (seek_q == SeekRequest && step_grant_i) begin
        seek_q <= SeekRun;
      end
      if (seek_q == SeekRun && settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if (step_end) begin
        charge_q <= (charge_q > ~32'(step_rsp_i.cycles)) ? '1 : charge_q + 32'(step_rsp_i.cycles);
        if (run_phase_q == RunBirth) begin
          seek_q <= (settle_q == '0) ? SeekDecide : SeekSettle;
        end else if ((run_phase_q == RunGate && step_rsp_i.gate_more) || walk_ready
                     || run_phase_q == RunAssoc) begin
          seek_q <= SeekDecide;
        end else begin
          seek_q <= SeekWalk;
        end
      end
      if (seek_q == SeekSettle) begin
        if (settle_q != '0) begin
          settle_q <= settle_q - 1'b1;
        end else if (again_q || !(run_phase_q inside {RunPredict, RunGate, RunUpdate})) begin
          seek_q <= SeekDecide;
        end else begin
          seek_q <= SeekWalk;
        end
      end
      if (seek_q == SeekWalk && walk_ready) begin
        seek_q <= SeekDecide;
      end

      unique case (run_phase_q)
        RunIdle: begin
          if (promote_i) begin
            run_valid_q   <= 1'b1;
            run_phase_q   <= RunSetup;
            seek_q        <= SeekDecide;
            run_ctx_q     <= next_ctx_i;
            charge_q      <= '0;
            birth_end_q   <= 1'b0;
            again_q       <= 1'b0;
            cursor_q      <= '0;
          end
        end

        RunSetup: begin
          if (seek_q == SeekDecide) begin
            if (end_now) begin
              run_phase_q <= RunEnd;
            end else begin
              step_q        <= '0;
              step_q.kind   <= StepSetup;
              step_q.client <= Client;
              seek_q        <= SeekRequest;
            end
          end
          if (step_end) begin
            run_phase_q <= RunPredict;
          end
        end

        RunPredict, RunGate, RunUpdate: begin
          if (seek_q == SeekDecide) begin
            if (end_now) begin
              run_phase_q <= RunEnd;
            end else if (again_q) begin
              // Further GATE step of the same slot
              step_q.first <= 1'b0;
              seek_q       <= SeekRequest;
            end else if (walk_found) begin
              cursor_q      <= (SlotWidth + 1)'(walk_slot) + 1'b1;
              step_q        <= '0;
              step_q.client <= Client;
              step_q.slot   <= walk_slot;
              unique case (run_phase_q)
                RunPredict: step_q.kind <= StepPredict;
                RunGate: begin
                  step_q.kind  <= StepGate;
                  step_q.first <= 1'b1;
                end
                default: begin
                  step_q.kind       <= StepUpdate;
                  step_q.matched    <= slot_matched_i[walk_index];
                  step_q.npd        <= slot_npd_i[walk_index];
                  step_q.below_rmin <= slot_below_rmin_i[walk_index];
                end
              endcase
              if (run_phase_q != RunUpdate || out_room_i) begin
                seek_q <= SeekRequest;
              end
            end else begin
              // End of the pass
              seek_q   <= SeekSettle;
              settle_q <= '0;
              cursor_q <= '0;
              unique case (run_phase_q)
                RunPredict: begin
                  run_phase_q <= RunLoadWait;
                  seek_q      <= SeekDecide;
                end
                RunGate: begin
                  run_phase_q  <= RunAssoc;
                  assoc_more_q <= 1'b1;
                  rescan_q     <= 1'b0;
                  seek_q       <= SeekDecide;
                end
                default: begin
                  run_phase_q <= RunBirth;
                  seek_q      <= SeekDecide;
                end
              endcase
            end
          end
          if (step_end) begin
            again_q <= run_phase_q == RunGate && step_rsp_i.gate_more;
          end
        end

        // ASSOC steps until no free track is left. A truncated list that
        // runs out stops the step, and its rescan runs as GATE steps of the
        // slot before the ASSOC steps resume.
        RunAssoc: begin
          if (seek_q == SeekDecide) begin
            if (end_now) begin
              run_phase_q <= RunEnd;
            end else if (again_q || rescan_q) begin
              step_q        <= '0;
              step_q.kind   <= StepGate;
              step_q.client <= Client;
              step_q.slot   <= rescan_slot_q;
              step_q.first  <= !again_q;
              step_q.rescan <= 1'b1;
              seek_q        <= SeekRequest;
            end else if (assoc_more_q) begin
              step_q        <= '0;
              step_q.kind   <= StepAssoc;
              step_q.client <= Client;
              step_q.slot   <= partition_i.first;
              seek_q        <= SeekRequest;
            end else begin
              run_phase_q <= RunOutWait;
            end
          end
          if (step_end) begin
            if (step_q.kind == StepAssoc) begin
              assoc_more_q  <= step_rsp_i.assoc_more;
              rescan_q      <= step_rsp_i.rescan;
              rescan_slot_q <= step_rsp_i.rescan_slot;
              again_q       <= 1'b0;
            end else begin
              rescan_q <= 1'b0;
              again_q  <= step_rsp_i.gate_more;
            end
          end
        end

        RunLoadWait: begin
          if (end_now) begin
            run_phase_q <= RunEnd;
          end else if (load_done_i) begin
            run_phase_q <= RunGate;
            seek_q      <= SeekSettle;
            settle_q    <= '0;
          end
        end

        // Output counters belong to the draining frame until it completes
        RunOutWait: begin
          if (end_now) begin
            run_phase_q <= RunEnd;
          end else if (!drain_valid_i) begin
            run_phase_q <= RunUpdate;
            seek_q      <= SeekSettle;
            settle_q    <= '0;
          end
        end

        RunBirth: begin
          if (seek_q == SeekDecide) begin
            if (end_now) begin
              run_phase_q <= RunEnd;
            end else if (birth_done) begin
              run_valid_q <= 1'b0;
              run_phase_q <= RunIdle;
            end else if (out_room_i) begin
              step_q        <= '0;
              step_q.kind   <= StepBirth;
              step_q.client <= Client;
              step_q.slot   <= free_slot_i;
              step_q.det    <= birth_next_i;
              seek_q        <= SeekRequest;
            end
          end
          if (seek_q == SeekRequest && step_grant_i) begin
            settle_q <= SettleWidth'(SettleCycles - 1);
          end
          if (step_end) begin
            if ((DetCountWidth)'(step_q.det) + 1'b1 >= det_stored_i) begin
              birth_end_q <= 1'b1;
            end
          end
        end

        // Early end: no step is in flight here
        RunEnd: begin
          if (release_i) begin
            run_valid_q <= 1'b0;
            run_phase_q <= RunIdle;
          end
        end

        default: run_phase_q <= RunIdle;
      endcase

      if (end_enter) begin
        run_phase_q <= RunEnd;
        seek_q      <= SeekDecide;
      end
    end
  end

  assign step_valid_o  = run_valid_q && seek_q == SeekRequest;
  assign step_req_o    = step_q;
  assign run_valid_o   = run_valid_q;
  assign run_ended_o   = run_phase_q == RunEnd;
  assign list_in_use_o = run_valid_q
                      && run_phase_q inside {RunGate, RunAssoc, RunOutWait, RunUpdate, RunBirth};
  assign end_enter_o   = end_enter;
  assign birth_done_o  = birth_done;
  assign birth_end_o   = birth_end_q;
  assign charge_o      = charge_q;
  assign ctx_o         = run_ctx_q;

  // Pulses
  logic assoc_start_q;
  logic out_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assoc_start_q <= 1'b0;
      out_start_q   <= 1'b0;
    end else begin
      assoc_start_q <= run_phase_q == RunLoadWait && !end_now && load_done_i;
      out_start_q   <= run_phase_q == RunOutWait && !end_now && !drain_valid_i;
    end
  end

  assign assoc_start_o = assoc_start_q;
  assign out_start_o   = out_start_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  step_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   step_valid_o && !step_grant_i && !end_now |=> step_valid_o && $stable(
      step_req_o
  ))
  else $error("step request dropped before its grant");

  step_withdrawn_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   step_valid_o && !step_grant_i && end_now |=> !step_valid_o && run_ended_o)
  else $error("step request of an ended frame still offered");

  done_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_done_i |-> seek_q == SeekRun)
  else $error("step done without a step");

  ctx_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_step |=> $stable(
      ctx_o
  ) || !in_step)
  else $error("frame context changed during a step");

  update_after_drain_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_start_o |-> !drain_valid_i)
  else $error("output counters restarted while a frame drains");

  prefetch_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_valid_q && seek_q == SeekDecide && !again_q && walk_found
                   && run_phase_q inside {RunPredict, RunGate, RunUpdate}
                   |-> walk_bits[walk_index])
  else $error("slot found by the walk is no longer marked");

  own_client_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_o |-> step_req_o.client == Client)
  else $error("step of another client");

  step_in_partition_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   step_valid_o && step_req_o.kind inside {StepPredict, StepGate, StepAssoc, StepUpdate}
                   |-> step_req_o.slot >= partition_i.first && step_req_o.slot <= partition_i.last)
  else $error("step on a slot outside the partition");

  ended_running_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_phase_q == RunEnd |-> run_valid_q)
  else $error("early end without a running frame");
`endif

endmodule
