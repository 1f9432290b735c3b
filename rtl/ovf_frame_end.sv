// Drain, completion and soft reset sequencing of one client's frames.
module ovf_frame_end
  import ovf_pkg::*;
(
  input logic clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Running frame
  input  logic       run_valid_i,
  input  logic       run_ended_i,   // stopped at a step boundary
  input  ovf_compl_t run_entry_i,
  input  logic       end_enter_i,
  input  logic        promote_i,
  input  ovf_buffer_t run_buffer_i,
  input  logic        run_fault_i,   // refused read of the running frame's own list
  input  logic        run_loaded_i,  // its list is in, so it reads no more
  output logic       run_fault_o,
  input  logic       birth_done_i,
  input  ovf_compl_t drain_entry_i,

  // Next descriptor
  input  logic               next_held_i,
  input  logic               next_error_i,
  input  logic        [31:0] next_tag_i,
  input  ovf_status_e        next_status_i,
  output logic               next_post_o,
  output logic               next_release_o,

  // Soft reset
  input  logic soft_reset_i,
  input  logic desc_valid_i,
  output logic desc_pop_o,
  output logic reset_idle_o,
  output logic reset_stop_o,
  output logic run_release_o,
  output logic soft_reset_busy_o,

  // Faults and transfers
  input logic part_fault_i,
  input logic desc_busy_i,
  input logic load_busy_i,
  input logic rd_outstanding_i,
  input logic wr_outstanding_i,

  // Output records
  input logic        out_idle_i,
  input logic        out_error_i,
  input logic [15:0] out_records_i,
  input logic        out_overflow_i,
  input logic [15:0] npd_deleted_i,
  input logic [15:0] below_rmin_i,
  input logic [15:0] births_i,

  // Results
  output logic       drain_valid_o,
  output logic       drain_fault_o,
  output logic             client_clear_o,
  output ovf_buffer_mask_t clear_buffers_o,
  output logic       compl_push_o,
  output ovf_compl_t compl_entry_o
);

  // The gate unit and the output buffer follow a clear within two cycles
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleWidth = 2;

  typedef enum logic [1:0] {
    EndStop,
    EndWait,
    EndSettle,
    EndPost
  } end_state_e;

  typedef enum logic [2:0] {
    ResetIdle,
    ResetStop,
    ResetWait,
    ResetPost,
    ResetSettle
  } reset_state_e;

  // EARLY END
  logic                           fault_q;
  end_state_e                     end_state_q;
  ovf_status_e                    end_status_q;
  logic         [SettleWidth-1:0] end_settle_q;

  // DRAINING FRAME
  logic                           drain_valid_q;
  logic         [SettleWidth-1:0] drain_settle_q;
  logic                           drain_fault_q;
  logic                           drain_cleared_q;
  ovf_compl_t                     drain_entry_q;

  // SOFT RESET
  reset_state_e                   reset_state_q;
  logic         [SettleWidth-1:0] reset_settle_q;
  logic                           reset_drain_q;
  logic                           reset_run_q;
  logic                           reset_next_q;

  logic                           reset_idle;
  logic                           post_drain;
  logic                           post_run;
  logic                           post_next;
  logic                           post_reset;
  logic                           run_stopped;  // no frame runs, or it stops at its step boundary
  logic                           end_clear;
  logic                           drain_clear;
  logic                           reset_clear;
  ovf_compl_t                     reset_entry;

  assign reset_idle = reset_state_q == ResetIdle;

  // EARLY END
  // A partition fault ends the running frame, including one promoted in the
  // same cycle, and marks the draining one. The burst at fault may belong to
  // either, and the tracks are cleared under both.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else if ((part_fault_i && (promote_i || (run_valid_i && !run_ended_i)))
              || (run_fault_i && run_valid_i && !run_ended_i)) begin
      fault_q <= 1'b1;
    end else if (run_ended_i || !run_valid_i) begin
      fault_q <= 1'b0;
    end
  end

  // The running frame has stopped at a step boundary. Its completion waits
  // for a draining frame, then for every transfer it started.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_state_q  <= EndStop;
      end_status_q <= StatusOk;
      end_settle_q <= '0;
    end else if (end_enter_i) begin
      end_state_q <= EndStop;
    end else if (run_valid_i && run_ended_i && reset_idle) begin
      unique case (end_state_q)
        EndStop: begin
          end_status_q <= fault_q ? StatusPartFault : StatusBudget;
          end_state_q  <= drain_valid_q ? EndWait : EndSettle;
          end_settle_q <= SettleWidth'(SettleCycles - 1);
        end
        EndWait: begin
          if (!drain_valid_q) begin
            end_state_q  <= EndSettle;
            end_settle_q <= SettleWidth'(SettleCycles - 1);
          end
        end
        // Reads still outstanding after the list is in belong to the next
        // frame, so they do not hold this completion.
        EndSettle: begin
          if (end_settle_q != '0) begin
            end_settle_q <= end_settle_q - 1'b1;
          end else if ((run_loaded_i || (!load_busy_i && !rd_outstanding_i))
                       && !wr_outstanding_i && out_idle_i) begin
            end_state_q <= EndPost;
          end
        end
        default: ;
      endcase
    end
  end

  // DRAIN
  // The frame's records may still be in flight while the next frame runs its
  // first passes. Its counters stay valid because the next frame's UPDATE
  // waits for this completion.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q   <= 1'b0;
      drain_settle_q  <= '0;
      drain_fault_q   <= 1'b0;
      drain_cleared_q <= 1'b0;
      drain_entry_q   <= '0;
    end else begin
      if (birth_done_i) begin
        drain_valid_q   <= 1'b1;
        drain_settle_q  <= SettleWidth'(SettleCycles - 1);
        drain_fault_q   <= 1'b0;
        drain_cleared_q <= 1'b0;
        drain_entry_q   <= drain_entry_i;
      end else if (drain_valid_q) begin
        if (drain_settle_q != '0) begin
          drain_settle_q <= drain_settle_q - 1'b1;
        end
        if (part_fault_i) begin
          drain_fault_q <= 1'b1;
        end
        if (drain_clear) begin
          drain_cleared_q <= 1'b1;
        end
        if (post_drain || (reset_state_q == ResetPost && post_reset && reset_drain_q)) begin
          drain_valid_q <= 1'b0;
        end
      end
    end
  end

  // CLEAR
  // The tracks are cleared as soon as the frame has ended, so that the
  // output buffer drops the records it has not started. Records of a
  // draining frame are kept until it completes, unless a fault ended it.
  // A faulted drain drops its queued records at once, or once the running
  // frame has stopped at its step boundary. Every clear is taken in the
  // cycle of that boundary, so an early end, a faulted drain and a soft
  // reset all reach the output buffer in the cycle after it.
  assign run_stopped = !run_valid_i || run_ended_i || end_enter_i;
  assign end_clear = reset_idle && !drain_valid_q
                  && (end_enter_i || (run_valid_i && run_ended_i && end_state_q == EndWait));
  assign drain_clear = reset_idle && drain_valid_q && drain_fault_q && !drain_cleared_q
                    && run_stopped;
  assign reset_clear = reset_state_q == ResetStop && run_stopped;

  // An early end clears the ended frame's buffer only, so a list already
  // loaded for the next frame survives. A draining frame no longer owns a
  // buffer, and a soft reset clears both.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      client_clear_o  <= 1'b0;
      clear_buffers_o <= '0;
    end else begin
      client_clear_o  <= end_clear || drain_clear || reset_clear;
      clear_buffers_o <= '0;
      if (reset_clear) begin
        clear_buffers_o <= '1;
      end else if (end_clear) begin
        clear_buffers_o[run_buffer_i] <= 1'b1;
      end
    end
  end

  // COMPLETION
  assign post_drain = drain_valid_q && drain_settle_q == '0 && out_idle_i && reset_idle;
  assign post_run   = run_valid_i && run_ended_i && end_state_q == EndPost && reset_idle;
  assign post_next  = next_error_i && !run_valid_i && !drain_valid_q && reset_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compl_push_o  <= 1'b0;
      compl_entry_o <= '0;
    end else begin
      compl_push_o  <= post_drain || post_run || post_next || post_reset;
      compl_entry_o <= '0;
      if (post_drain) begin
        compl_entry_o <= drain_entry_q;
        if (drain_fault_q) begin
          compl_entry_o        <= '0;
          compl_entry_o.tag    <= drain_entry_q.tag;
          compl_entry_o.status <= StatusPartFault;
          compl_entry_o.charge <= drain_entry_q.charge;
        end else begin
          compl_entry_o.out_write_error <= out_error_i;
          compl_entry_o.out_overflow    <= out_overflow_i;
          compl_entry_o.records         <= out_records_i;
          compl_entry_o.npd_deleted     <= npd_deleted_i;
          compl_entry_o.below_rmin      <= below_rmin_i;
          compl_entry_o.births          <= births_i;
        end
      end else if (post_run) begin
        compl_entry_o        <= run_entry_i;
        compl_entry_o.status <= end_status_q;
      end else if (post_next) begin
        compl_entry_o.tag    <= next_tag_i;
        compl_entry_o.status <= next_status_i;
      end else if (post_reset) begin
        compl_entry_o <= reset_entry;
      end
    end
  end

  // SOFT RESET
  // The running frame stops at its step boundary and the tracks are cleared,
  // every transfer returns, then each frame in flight and each queued
  // descriptor gets an ABORTED completion in queue order.
  always_comb begin
    reset_entry        = '0;
    reset_entry.status = StatusAborted;
    if (reset_drain_q) begin
      reset_entry.tag    = drain_entry_q.tag;
      reset_entry.charge = drain_entry_q.charge;
    end else if (reset_run_q) begin
      reset_entry.tag    = run_entry_i.tag;
      reset_entry.charge = run_entry_i.charge;
    end else if (reset_next_q) begin
      reset_entry.tag = next_tag_i;
    end
  end

  assign post_reset = reset_state_q == ResetPost
                   && (reset_drain_q || reset_run_q || reset_next_q || desc_valid_i);
  assign desc_pop_o = reset_state_q == ResetPost && !reset_drain_q && !reset_run_q
                   && !reset_next_q && desc_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state_q  <= ResetIdle;
      reset_settle_q <= '0;
      reset_drain_q  <= 1'b0;
      reset_run_q    <= 1'b0;
      reset_next_q   <= 1'b0;
    end else begin
      unique case (reset_state_q)
        ResetIdle: begin
          if (soft_reset_i) begin
            reset_state_q <= ResetStop;
          end
        end
        ResetStop: begin
          if (run_stopped) begin
            reset_state_q <= ResetWait;
          end
        end
        ResetWait: begin
          if (!desc_busy_i && !load_busy_i && !rd_outstanding_i && !wr_outstanding_i
              && out_idle_i) begin
            reset_state_q <= ResetPost;
            reset_drain_q <= drain_valid_q;
            reset_run_q   <= run_valid_i;
            reset_next_q  <= next_held_i;
          end
        end
        ResetPost: begin
          if (reset_drain_q) begin
            reset_drain_q <= 1'b0;
          end else if (reset_run_q) begin
            reset_run_q <= 1'b0;
          end else if (reset_next_q) begin
            reset_next_q <= 1'b0;
          end else if (!desc_valid_i) begin
            reset_state_q  <= ResetSettle;
            reset_settle_q <= SettleWidth'(SettleCycles - 1);
          end
        end
        ResetSettle: begin
          if (reset_settle_q != '0) begin
            reset_settle_q <= reset_settle_q - 1'b1;
          end else if (!rd_outstanding_i && !wr_outstanding_i && out_idle_i) begin
            reset_state_q <= ResetIdle;
          end
        end
        default: reset_state_q <= ResetIdle;
      endcase
    end
  end

  assign next_post_o = post_next;
  assign next_release_o    = reset_state_q == ResetPost && post_reset && !reset_drain_q
                          && !reset_run_q && reset_next_q;
  assign run_release_o     = post_run
                          || (reset_state_q == ResetPost && post_reset && !reset_drain_q
                              && reset_run_q);
  assign reset_idle_o = reset_idle;
  assign reset_stop_o = reset_state_q == ResetStop;
  assign soft_reset_busy_o = !reset_idle;
  assign drain_valid_o = drain_valid_q;
  assign drain_fault_o = drain_fault_q;
  assign run_fault_o = fault_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  one_completion_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {post_drain, post_run, post_next, post_reset}
  ))
  else $error("two completions in one cycle");

  order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   post_next |-> !run_valid_i && !drain_valid_q)
  else $error("descriptor error posted ahead of an earlier frame");

  drain_after_birth_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) birth_done_i |-> !drain_valid_q)
  else $error("second frame drains before the first completed");

  quiet_post_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   post_run || post_reset |-> out_idle_i && !wr_outstanding_i)
  else $error("early completion with transfers outstanding");

  reset_clear_at_boundary_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reset_state_q == ResetStop && end_enter_i |=> client_clear_o)
  else $error("soft reset clear later than the step boundary");
`endif

endmodule
