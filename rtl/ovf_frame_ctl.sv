// Frame control of one client: descriptor fetch, list loads, completion and resets.
module ovf_frame_ctl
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
  input logic           global_enable_i,
  input ovf_partition_t partition_i,

  // Queues
  input  logic            desc_valid_i,
  input  ovf_desc_entry_t desc_entry_i,
  output logic            desc_pop_o,
  output logic            compl_push_o,
  output ovf_compl_t      compl_entry_o,

  // Control and status
  input  logic soft_reset_i,
  output logic soft_reset_busy_o,
  output logic client_clear_o,
  input  logic write_refused_i,   // write burst refused by the guard
  input  logic track_fault_i,     // track access refused in the previous cycle
  input  logic read_refused_i,    // read burst refused by the guard
  output logic frame_busy_o,
  output logic has_work_o,

  // Read port
  output logic         rd_req_valid_o,
  output ovf_rd_req_t  rd_req_o,
  input  logic         rd_req_ready_i,
  input  logic         rd_beat_valid_i,
  input  ovf_rd_beat_t rd_beat_i,
  input  logic         rd_outstanding_i,
  input  logic         wr_outstanding_i,

  // Detection store
  output ovf_buffer_mask_t         clear_buffers_o,
  output f32_t                     load_r_min_o,
  output f32_t                     load_r_max_o,
  output logic                     load_start_o,
  output ovf_buffer_t              load_buffer_o,
  output logic                     load_beat_valid_o,
  output ovf_buffer_t              load_beat_buffer_o,
  output logic [             63:0] load_beat_o,
  output logic                     load_error_o,
  input  logic                     load_done_i,
  output ovf_buffer_t              run_buffer_o,
  input  logic [DetCountWidth-1:0] det_stored_i,
  input  logic [DetCountWidth-1:0] det_rejected_i,

  // Frame context
  output ovf_frame_ctx_t frame_ctx_o,
  output ovf_meas_ctx_t  meas_ctx_o,

  // Steps
  output logic          step_valid_o,
  output ovf_step_req_t step_req_o,
  input  logic          step_grant_i,
  input  logic          step_done_i,
  input  ovf_step_rsp_t step_rsp_i,

  // Slot and association state
  input  logic [Cfg.Tracks-1:0] slot_valid_i,
  input  logic [Cfg.Tracks-1:0] slot_live_i,
  input  logic [Cfg.Tracks-1:0] slot_matched_i,
  input  logic [Cfg.Tracks-1:0] slot_npd_i,
  input  logic [Cfg.Tracks-1:0] slot_below_rmin_i,
  output logic                  assoc_start_o,
  input  logic                  birth_next_valid_i,
  input  logic [  DetWidth-1:0] birth_next_i,
  input  logic [DetCountWidth-1:0] det_taken_i,
  input  logic                  free_valid_i,
  input  logic [ SlotWidth-1:0] free_slot_i,

  // Output records
  output logic        out_start_o,
  input  logic        out_room_i,
  input  logic        out_idle_i,
  input  logic        out_error_i,
  input  logic [15:0] out_records_i,
  input  logic        out_overflow_i,
  input  logic [15:0] npd_deleted_i,
  input  logic [15:0] below_rmin_i,
  input  logic [15:0] births_i
);

  // NEXT DESCRIPTOR
  logic                                 next_empty;
  logic                                 next_ok;
  logic                                 next_error;
  ovf_desc_entry_t                      next_entry;
  ovf_desc_t                            next_desc;
  ovf_status_e                          next_status;
  logic            [              31:0] next_tag;
  logic                                 next_post;
  logic                                 next_release;

  // RUNNING FRAME
  ovf_frame_ctx_t                       next_ctx;
  logic                                 run_valid;
  logic                                 run_ended;
  logic                                 list_in_use;
  ovf_frame_ctx_t                       run_ctx;
  logic            [              31:0] charge;
  logic                                 birth_end;
  logic                                 fault_q;

  // FRAME CONTEXTS
  // The running frame owns run_buffer_q and the next frame the other buffer.
  // Load results are kept per buffer, so they follow a frame when it is
  // promoted.
  ovf_buffer_t                          run_buffer_q;
  ovf_buffer_t                          next_buffer;
  logic                                 next_load_q;  // the next frame's LOAD has started
  f32_t                                 load_r_min_q;
  f32_t                                 load_r_max_q;
  logic            [     AddrWidth-1:0] load_addr_q;
  logic            [ DetCountWidth-1:0] load_count_q;
  logic                                 write_fault_q;
  logic                                 read_fault_q;
  logic                                 next_load_start;
  logic                                 load_idle;
  ovf_buffer_t                          load_buffer;
  ovf_buffer_mask_t                     load_kill;
  ovf_buffer_mask_t                     load_done;
  ovf_buffer_mask_t                     load_det_error;
  ovf_buffer_mask_t                     load_fault;
  logic            [ DetCountWidth-1:0] load_rejected [DetBuffers];
  logic                                 run_load_done;
  logic                                 run_load_fault;

  // COMPLETION AND SOFT RESET
  logic                                 drain_valid;
  logic                                 drain_fault;
  logic                                 reset_idle;
  logic                                 reset_stop;
  logic                                 reset_pop;
  logic                                 run_release;
  ovf_compl_t                           run_entry;
  ovf_compl_t                           drain_entry;

  // Sub-unit links
  logic                                 desc_fetch;
  logic                                 desc_taken;
  logic                                 desc_kill;
  logic                                 desc_busy;
  logic                                 desc_beat_valid;
  logic            [               2:0] desc_beat_index;
  logic            [              63:0] desc_beat;
  logic                                 desc_beat_error;
  logic                                 load_go;
  logic                                 load_busy;

  // Decisions
  logic                                 fetch_allowed;
  logic                                 promote;
  logic                                 end_enter;
  logic                                 birth_done;
  logic            [ DetCountWidth-1:0] births_left;

  // READS
  ovf_frame_rd u_rd (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .desc_fetch_i     (desc_fetch),
    .desc_addr_i      (next_entry.addr),
    .desc_taken_o     (desc_taken),
    .desc_kill_i      (desc_kill),
    .desc_busy_o      (desc_busy),
    .desc_beat_valid_o(desc_beat_valid),
    .desc_beat_index_o(desc_beat_index),
    .desc_beat_o      (desc_beat),
    .desc_beat_error_o(desc_beat_error),
    .load_go_i        (load_go),
    .load_buffer_i    (load_buffer),
    .load_addr_i      (load_addr_q),
    .load_beats_i     ({load_count_q, 1'b0}),
    .load_kill_i      (load_kill),
    .load_busy_o      (load_busy),
    .load_beat_valid_o(load_beat_valid_o),
    .load_beat_buffer_o(load_beat_buffer_o),
    .load_beat_o      (load_beat_o),
    .load_error_o     (load_error_o),
    .rd_req_valid_o   (rd_req_valid_o),
    .rd_req_o         (rd_req_o),
    .rd_req_ready_i   (rd_req_ready_i),
    .rd_beat_valid_i  (rd_beat_valid_i),
    .rd_beat_i        (rd_beat_i)
  );

  // NEXT DESCRIPTOR
  // Fetched once the running frame's list is loaded, so that one list at a
  // time uses the read port, and held checked until the running frame's
  // BIRTH ends. Its own list loads meanwhile.
  assign fetch_allowed = desc_valid_i && global_enable_i && reset_idle && next_empty
                      && (!run_valid || run_load_done) && !run_ended;
  assign desc_pop_o = fetch_allowed || reset_pop;
  assign desc_kill = reset_stop;

  ovf_frame_next #(
    .Cfg(Cfg)
  ) u_next (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .base_i           (partition_i.base),
    .limit_i          (partition_i.limit),
    .take_i           (fetch_allowed),
    .entry_i          (desc_entry_i),
    .fetch_en_i       (reset_idle),
    .drop_i           (reset_stop),
    .release_i        (next_release),
    .promote_i        (promote),
    .post_i           (next_post),
    .desc_fetch_o     (desc_fetch),
    .desc_taken_i     (desc_taken),
    .desc_beat_valid_i(desc_beat_valid),
    .desc_beat_index_i(desc_beat_index),
    .desc_beat_i      (desc_beat),
    .desc_beat_error_i(desc_beat_error),
    .empty_o          (next_empty),
    .ok_o             (next_ok),
    .error_o          (next_error),
    .entry_o          (next_entry),
    .desc_o           (next_desc),
    .status_o         (next_status),
    .tag_o            (next_tag)
  );

  // NEXT FRAME LOAD
  assign next_buffer     = !run_buffer_q;
  assign next_load_start = next_ok && !next_load_q && load_idle && reset_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_buffer_q   <= '0;
      next_load_q    <= 1'b0;
      load_r_min_q   <= '0;
      load_r_max_q   <= '0;
      load_addr_q    <= '0;
      load_count_q   <= '0;
      write_fault_q  <= 1'b0;
      read_fault_q   <= 1'b0;
    end else begin
      write_fault_q  <= write_refused_i;
      read_fault_q   <= read_refused_i;
      if (next_load_start) begin
        next_load_q  <= 1'b1;
        load_r_min_q <= next_entry.params.r_min;
        load_r_max_q <= next_entry.params.r_max;
        load_addr_q  <= next_desc.det_addr;
        load_count_q <= next_desc.det_count;
      end
      if (promote) begin
        run_buffer_q <= next_buffer;
        next_load_q  <= 1'b0;
      end
      if (next_release) begin
        next_load_q <= 1'b0;
      end
    end
  end

  assign load_kill = {DetBuffers{!reset_idle}}
                   | (run_ended ? ovf_buffer_mask_t'(1) << run_buffer_q
                                                             : '0);

  assign run_load_done  = load_done[run_buffer_q];
  assign run_load_fault = run_valid && load_fault[run_buffer_q];

  // RUNNING FRAME
  assign promote = !run_valid && next_ok && next_load_q && reset_idle
                && !(drain_valid && drain_fault);
  assign next_ctx = '{desc: next_desc, params: next_entry.params};

  ovf_frame_run #(
    .Cfg         (Cfg),
    .ClientIndex (ClientIndex)
  ) u_run (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .partition_i        (partition_i),
    .promote_i          (promote),
    .next_ctx_i         (next_ctx),
    .reset_idle_i       (reset_idle),
    .fault_i            (fault_q),
    .load_done_i        (run_load_done),
    .load_fault_i       (run_load_fault),
    .drain_valid_i      (drain_valid),
    .release_i          (run_release),
    .run_valid_o        (run_valid),
    .run_ended_o        (run_ended),
    .list_in_use_o      (list_in_use),
    .end_enter_o        (end_enter),
    .birth_done_o       (birth_done),
    .birth_end_o        (birth_end),
    .charge_o           (charge),
    .ctx_o              (run_ctx),
    .step_valid_o       (step_valid_o),
    .step_req_o         (step_req_o),
    .step_grant_i       (step_grant_i),
    .step_done_i        (step_done_i),
    .step_rsp_i         (step_rsp_i),
    .slot_valid_i       (slot_valid_i),
    .slot_live_i        (slot_live_i),
    .slot_matched_i     (slot_matched_i),
    .slot_npd_i         (slot_npd_i),
    .slot_below_rmin_i  (slot_below_rmin_i),
    .assoc_start_o      (assoc_start_o),
    .birth_next_valid_i (birth_next_valid_i),
    .birth_next_i       (birth_next_i),
    .det_stored_i       (det_stored_i),
    .free_valid_i       (free_valid_i),
    .free_slot_i        (free_slot_i),
    .out_start_o        (out_start_o),
    .out_room_i         (out_room_i)
  );

  assign frame_ctx_o = run_ctx;
  assign meas_ctx_o = '{
          ex: run_ctx.desc.ex,
          ey: run_ctx.desc.ey,
          r_min: run_ctx.params.r_min
      };

  // LOAD
  // A list is read into its buffer as soon as its descriptor is checked,
  // beside the passes of the running frame or its own PREDICT pass. A refused
  // read is charged to the list in flight, because a client reads one list
  // or one descriptor at a time.
  ovf_frame_load u_load (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (next_load_start),
    .buffer_i      (next_buffer),
    .det_count_i   (next_desc.det_count),
    .kill_i        (load_kill),
    .load_error_i  (load_error_o),
    .error_buffer_i(load_beat_buffer_o),
    .refused_i     (read_fault_q),
    .load_busy_i   (load_busy),
    .load_done_i   (load_done_i),
    .det_rejected_i(det_rejected_i),
    .load_go_o     (load_go),
    .load_start_o  (load_start_o),
    .idle_o        (load_idle),
    .buffer_o      (load_buffer),
    .done_o        (load_done),
    .det_error_o   (load_det_error),
    .fault_o       (load_fault),
    .rejected_o    (load_rejected)
  );

  assign load_buffer_o = next_buffer;
  assign load_r_min_o  = load_r_min_q;
  assign load_r_max_o  = load_r_max_q;
  assign run_buffer_o  = run_buffer_q;

  // DRAIN, COMPLETION AND SOFT RESET
  // Held and born detections are both marked taken in the gate unit
  assign births_left = det_stored_i - det_taken_i;

  always_comb begin
    drain_entry = '0;
    drain_entry.tag = run_ctx.desc.tag;
    drain_entry.status = StatusOk;
    drain_entry.det_read_error = load_det_error[run_buffer_q];
    drain_entry.rejected = 16'(load_rejected[run_buffer_q]);
    drain_entry.births_dropped = (!birth_end && birth_next_valid_i && !free_valid_i)
                               ? 16'(births_left) : '0;
    drain_entry.charge = charge;

    run_entry = '0;
    run_entry.tag = run_ctx.desc.tag;
    run_entry.charge = charge;
  end

  ovf_frame_end u_end (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .run_valid_i      (run_valid),
    .run_ended_i      (run_ended),
    .run_entry_i      (run_entry),
    .end_enter_i      (end_enter),
    .promote_i        (promote),
    .run_buffer_i     (run_buffer_q),
    .run_fault_i      (run_load_fault),
    .run_loaded_i     (run_load_done),
    .run_fault_o      (fault_q),
    .birth_done_i     (birth_done),
    .drain_entry_i    (drain_entry),
    .next_held_i      (!next_empty),
    .next_error_i     (next_error),
    .next_tag_i       (next_tag),
    .next_status_i    (next_status),
    .next_post_o      (next_post),
    .next_release_o   (next_release),
    .soft_reset_i     (soft_reset_i),
    .desc_valid_i     (desc_valid_i),
    .desc_pop_o       (reset_pop),
    .reset_idle_o     (reset_idle),
    .reset_stop_o     (reset_stop),
    .run_release_o    (run_release),
    .soft_reset_busy_o(soft_reset_busy_o),
    .part_fault_i     (write_fault_q || track_fault_i),
    .desc_busy_i      (desc_busy),
    .load_busy_i      (load_busy),
    .rd_outstanding_i (rd_outstanding_i),
    .wr_outstanding_i (wr_outstanding_i),
    .out_idle_i       (out_idle_i),
    .out_error_i      (out_error_i),
    .out_records_i    (out_records_i),
    .out_overflow_i   (out_overflow_i),
    .npd_deleted_i    (npd_deleted_i),
    .below_rmin_i     (below_rmin_i),
    .births_i         (births_i),
    .drain_valid_o    (drain_valid),
    .drain_fault_o    (drain_fault),
    .client_clear_o   (client_clear_o),
    .clear_buffers_o  (clear_buffers_o),
    .compl_push_o     (compl_push_o),
    .compl_entry_o    (compl_entry_o)
  );

  // A frame stays busy in the cycle its completion is pushed, so that STATUS
  // shows it either in progress or held.
  assign frame_busy_o = run_valid || drain_valid || !next_empty || compl_push_o || !reset_idle;
  assign has_work_o   = run_valid || !next_empty || desc_valid_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  running_list_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !load_idle && run_valid && load_buffer == run_buffer_q
                   |-> !list_in_use)
  else $error("running frame's list still loading after its PREDICT pass");

  two_frames_two_buffers_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_valid && next_load_q && !load_idle |-> load_buffer != run_buffer_q)
  else $error("next frame loads into the running frame's buffer");

  other_list_is_next_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !load_idle && run_valid && load_buffer != run_buffer_q |-> next_load_q)
  else $error("list loading into a buffer that no frame owns");

  beat_to_loading_buffer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_beat_valid_o |-> !load_idle && load_beat_buffer_o == load_buffer)
  else $error("list beat outside the load of its buffer");

  next_after_running_list_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   next_load_start && run_valid |-> run_load_done)
  else $error("next list started before the running one was loaded");

  // The scheduler's proof takes this for granted
  clear_without_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) client_clear_o |-> !step_valid_o)
  else $error("client cleared while it requests a step");
`endif

endmodule
