// Overfall-EKF radar tracker coprocessor, top level.
module ovf_top
  import ovf_pkg::*, ovf_bus_pkg::*;
#(
  parameter ovf_cfg_t Cfg       = OvfDefaultCfg,
  parameter type      apb_req_t = ovf_apb_req_t,
  parameter type      apb_rsp_t = ovf_apb_rsp_t,
  parameter type      axi_req_t = ovf_axi_req_t,
  parameter type      axi_rsp_t = ovf_axi_rsp_t
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  apb_req_t               apb_req_i,
  output apb_rsp_t               apb_rsp_o,
  output axi_req_t               axi_req_o,
  input  axi_rsp_t               axi_rsp_i,
  output logic [Cfg.Clients-1:0] irq_o
);

  localparam int unsigned Clients = Cfg.Clients;
  localparam int unsigned Tracks  = Cfg.Tracks;

  // GLOBAL REGISTERS
  logic                       global_enable;
  logic [15:0]                quantum;
  logic [3:0]                 weight [Clients];
  ovf_partition_t             stage [Clients];
  ovf_partition_t             active [Clients];
  logic                       commit_valid;
  logic [ClientWidth-1:0]     commit_client;
  logic [Clients-1:0]         commit_ready;
  logic                       commit_clear;
  ovf_partition_t             commit_old;
  ovf_partition_t             commit_new;
  logic [Clients-1:0]         guard_fault;

  // CLIENT CONTROL AND QUEUES
  logic [Clients-1:0]         client_enable;
  logic [Clients-1:0]         soft_reset;
  logic [Clients-1:0]         soft_reset_busy;
  logic [Clients-1:0]         client_clear;
  logic [Clients-1:0]         frame_busy;
  logic [Clients-1:0]         push_valid;
  ovf_desc_entry_t            push_entry;
  logic [Clients-1:0]         push_ok;
  logic [Clients-1:0]         desc_valid;
  ovf_desc_entry_t            desc_entry [Clients];
  logic [Clients-1:0]         desc_pop;
  logic [Clients-1:0]         compl_push;
  ovf_compl_t                 compl_entry [Clients];
  logic [Clients-1:0]         compl_valid;
  ovf_compl_t                 compl_head [Clients];
  logic [Clients-1:0]         compl_pop;
  logic [Clients-1:0]         irq_enable;
  logic [Clients-1:0]         irq_clear;
  logic [Clients-1:0]         irq_status;
  logic [2:0]                 desc_level [Clients];
  logic [2:0]                 compl_level [Clients];
  logic [CounterWidth-1:0]    frames [Clients];
  logic [CounterWidth-1:0]    engine_cycles [Clients];

  // FRAME CONTEXTS AND STEPS
  ovf_frame_ctx_t             frame_ctx [Clients];
  ovf_meas_ctx_t              meas_ctx [Clients];
  logic [Clients-1:0]         has_work;
  logic [Clients-1:0]         step_valid;
  ovf_step_req_t              step_req [Clients];
  logic [Clients-1:0]         step_grant;
  logic [Clients-1:0]         step_done;
  ovf_step_rsp_t              step_rsp;

  logic                       eng_valid;
  ovf_step_req_t              eng_req;
  logic                       eng_ready;
  logic                       eng_accept;
  logic                       eng_done;
  ovf_step_rsp_t              eng_rsp;
  logic                       eng_step_start;
  ovf_step_req_t              eng_step;

  // AXI CLIENT PORTS
  logic [Clients-1:0]         rd_req_valid;
  ovf_rd_req_t                rd_req [Clients];
  logic [Clients-1:0]         rd_req_ready;
  logic [Clients-1:0]         rd_beat_valid;
  ovf_rd_beat_t               rd_beat;
  logic [Clients-1:0]         rd_outstanding;
  logic [Clients-1:0]         wr_req_valid;
  ovf_wr_req_t                wr_req [Clients];
  logic [Clients-1:0]         wr_req_ready;
  logic [Clients-1:0]         wr_beat_valid;
  ovf_wr_beat_t               wr_beat [Clients];
  logic [Clients-1:0]         wr_beat_ready;
  logic [Clients-1:0]         wr_resp_valid;
  logic                       wr_resp_error;
  logic [Clients-1:0]         wr_outstanding;

  // GUARD CHECKS
  logic [Clients-1:0]         trk_fault;
  logic                       rd_chk_valid;
  logic [ClientWidth-1:0]     rd_chk_client;
  logic [AddrWidth-1:0]       rd_chk_addr;
  logic [AddrWidth-1:0]       rd_chk_last;
  logic                       rd_chk_load;
  logic                       rd_chk_next_valid;
  logic [ClientWidth-1:0]     rd_chk_next_client;
  logic [AddrWidth-1:0]       rd_chk_next_addr;
  logic [AddrWidth-1:0]       rd_chk_next_last;
  logic                       rd_chk_ok;
  logic                       wr_chk_valid;
  logic [ClientWidth-1:0]     wr_chk_client;
  logic [AddrWidth-1:0]       wr_chk_addr;
  logic [AddrWidth-1:0]       wr_chk_last;
  logic                       wr_chk_load;
  logic                       wr_chk_next_valid;
  logic [ClientWidth-1:0]     wr_chk_next_client;
  logic [AddrWidth-1:0]       wr_chk_next_addr;
  logic [AddrWidth-1:0]       wr_chk_next_last;
  logic                       wr_chk_ok;

  // DETECTION LOAD AND STORE
  logic [Clients-1:0]         load_start;
  logic [Clients-1:0]         load_beat_valid;
  logic [63:0]                load_beat [Clients];
  logic [Clients-1:0]         load_error;
  logic [Clients-1:0]         load_done;
  logic [DetCountWidth-1:0]   det_stored [Clients];
  logic [DetCountWidth-1:0]   det_rejected [Clients];
  ovf_buffer_mask_t           clear_buffers [Clients];
  f32_t                       load_r_min [Clients];
  f32_t                       load_r_max [Clients];
  ovf_buffer_t                load_buffer [Clients];
  ovf_buffer_t                load_beat_buffer [Clients];
  ovf_buffer_t                run_buffer [Clients];
  logic [Clients-1:0]         read_refused;
  logic [Clients-1:0]         write_refused;
  f32_t                       fences [Clients][FencesPerClient];
  logic [Clients-1:0]         mark_rd_en;
  logic [FenceIndexWidth-1:0] mark_block;
  f32_t                       marks [Clients][MarksPerFence];
  logic [Clients-1:0]         det_rd_en;
  logic [DetWidth-1:0]        det_rd_addr;
  ovf_det_t                   det_rd_data [Clients];

  // ASSOCIATION STATE
  logic [Tracks-1:0]          slot_valid;
  logic [Tracks-1:0]          slot_live;
  logic [Tracks-1:0]          slot_matched;
  logic [Tracks-1:0]          slot_npd;
  logic [Tracks-1:0]          slot_below_rmin;
  logic [Clients-1:0]         assoc_start;
  logic [DetCountWidth-1:0]   det_taken [Clients];
  logic [Clients-1:0]         birth_next_valid;
  logic [DetWidth-1:0]        birth_next [Clients];
  logic [Clients-1:0]         free_valid;
  logic [SlotWidth-1:0]       free_slot [Clients];

  // ENGINE, GATE AND MEASUREMENT LINKS
  logic                       eng_trk_valid;
  ovf_trk_req_t               eng_trk_req;
  logic                       eng_trk_ready;
  logic                       gate_trk_valid;
  ovf_trk_req_t               gate_trk_req;
  logic                       gate_trk_ready;
  logic                       trk_rvalid_eng;
  logic                       trk_rvalid_gate;
  logic [TrackRowWidth-1:0]   trk_rdata;
  logic                       fin_valid;
  ovf_finish_req_t            fin_req;
  logic                       fin_done;
  ovf_finish_rsp_t            fin_rsp;
  logic                       fin_drain;
  logic                       meas_valid;
  ovf_meas_req_t              meas_req;
  logic                       meas_ready;
  logic                       meas_done;
  ovf_meas_rsp_t              meas_rsp;
  logic                       res_req_valid;
  ovf_residual_req_t          res_req;
  logic                       res_valid;
  ovf_residual_t              res;
  logic                       batch_valid;
  logic [NumLanes-1:0]        batch_mask;
  logic                       batch_last;
  logic                       batch_ack;
  logic                       dist_valid;
  f32_t                       lane_dist [NumLanes];
  logic                       gate_done;
  ovf_gate_rsp_t              gate_rsp;
  logic                       list_busy;
  ovf_det_t                   birth_det;

  // OUTPUT RECORDS
  logic [Clients-1:0]         out_start;
  logic [Clients-1:0]         out_room;
  logic [Clients-1:0]         out_idle;
  logic [Clients-1:0]         out_error;
  logic [15:0]                out_records [Clients];
  logic [Clients-1:0]         out_overflow;
  logic [15:0]                npd_deleted [Clients];
  logic [15:0]                below_rmin [Clients];
  logic [15:0]                births [Clients];

  // HOST INTERFACE
  ovf_apb_regs #(
    .Cfg       (Cfg),
    .apb_req_t (apb_req_t),
    .apb_rsp_t (apb_rsp_t)
  ) u_apb_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .apb_req_i         (apb_req_i),
    .apb_rsp_o         (apb_rsp_o),
    .global_enable_o   (global_enable),
    .quantum_o         (quantum),
    .weight_o          (weight),
    .stage_o           (stage),
    .active_i          (active),
    .commit_valid_o    (commit_valid),
    .commit_client_o   (commit_client),
    .commit_ready_i    (commit_ready),
    .guard_fault_i     (guard_fault),
    .track_fault_i     (trk_fault),
    .client_enable_o   (client_enable),
    .soft_reset_o      (soft_reset),
    .soft_reset_busy_i (soft_reset_busy),
    .frame_busy_i      (frame_busy),
    .push_valid_o      (push_valid),
    .push_entry_o      (push_entry),
    .push_ok_i         (push_ok),
    .compl_valid_i     (compl_valid),
    .compl_head_i      (compl_head),
    .compl_pop_o       (compl_pop),
    .irq_enable_o      (irq_enable),
    .irq_clear_o       (irq_clear),
    .irq_status_i      (irq_status),
    .desc_level_i      (desc_level),
    .compl_level_i     (compl_level),
    .frames_i          (frames),
    .engine_cycles_i   (engine_cycles)
  );

  for (genvar c = 0; c < Clients; c++) begin : g_client
    ovf_client_queue #(
      .Cfg (Cfg)
    ) u_client_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (client_enable[c]),
      .soft_reset_busy_i (soft_reset_busy[c]),
      .push_valid_i      (push_valid[c]),
      .push_entry_i      (push_entry),
      .push_ok_o         (push_ok[c]),
      .desc_valid_o      (desc_valid[c]),
      .desc_entry_o      (desc_entry[c]),
      .desc_pop_i        (desc_pop[c]),
      .compl_push_i      (compl_push[c]),
      .compl_entry_i     (compl_entry[c]),
      .compl_valid_o     (compl_valid[c]),
      .compl_head_o      (compl_head[c]),
      .compl_pop_i       (compl_pop[c]),
      .irq_enable_i      (irq_enable[c]),
      .irq_clear_i       (irq_clear[c]),
      .irq_status_o      (irq_status[c]),
      .irq_o             (irq_o[c]),
      .desc_level_o      (desc_level[c]),
      .compl_level_o     (compl_level[c]),
      .frames_o          (frames[c])
    );

    ovf_frame_ctl #(
      .Cfg         (Cfg),
      .ClientIndex (c)
    ) u_frame_ctl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .global_enable_i    (global_enable),
      .partition_i        (active[c]),
      .desc_valid_i       (desc_valid[c]),
      .desc_entry_i       (desc_entry[c]),
      .desc_pop_o         (desc_pop[c]),
      .compl_push_o       (compl_push[c]),
      .compl_entry_o      (compl_entry[c]),
      .soft_reset_i       (soft_reset[c]),
      .soft_reset_busy_o  (soft_reset_busy[c]),
      .client_clear_o     (client_clear[c]),
      .write_refused_i    (write_refused[c]),
      .track_fault_i      (trk_fault[c]),
      .read_refused_i     (read_refused[c]),
      .frame_busy_o       (frame_busy[c]),
      .has_work_o         (has_work[c]),
      .rd_req_valid_o     (rd_req_valid[c]),
      .rd_req_o           (rd_req[c]),
      .rd_req_ready_i     (rd_req_ready[c]),
      .rd_beat_valid_i    (rd_beat_valid[c]),
      .rd_beat_i          (rd_beat),
      .rd_outstanding_i   (rd_outstanding[c]),
      .wr_outstanding_i   (wr_outstanding[c]),
      .clear_buffers_o    (clear_buffers[c]),
      .load_r_min_o       (load_r_min[c]),
      .load_r_max_o       (load_r_max[c]),
      .load_start_o       (load_start[c]),
      .load_buffer_o      (load_buffer[c]),
      .load_beat_valid_o  (load_beat_valid[c]),
      .load_beat_buffer_o (load_beat_buffer[c]),
      .load_beat_o        (load_beat[c]),
      .load_error_o       (load_error[c]),
      .load_done_i        (load_done[c]),
      .run_buffer_o       (run_buffer[c]),
      .det_stored_i       (det_stored[c]),
      .det_rejected_i     (det_rejected[c]),
      .frame_ctx_o        (frame_ctx[c]),
      .meas_ctx_o         (meas_ctx[c]),
      .step_valid_o       (step_valid[c]),
      .step_req_o         (step_req[c]),
      .step_grant_i       (step_grant[c]),
      .step_done_i        (step_done[c]),
      .step_rsp_i         (step_rsp),
      .slot_valid_i       (slot_valid),
      .slot_live_i        (slot_live),
      .slot_matched_i     (slot_matched),
      .slot_npd_i         (slot_npd),
      .slot_below_rmin_i  (slot_below_rmin),
      .assoc_start_o      (assoc_start[c]),
      .birth_next_valid_i (birth_next_valid[c]),
      .birth_next_i       (birth_next[c]),
      .det_taken_i        (det_taken[c]),
      .free_valid_i       (free_valid[c]),
      .free_slot_i        (free_slot[c]),
      .out_start_o        (out_start[c]),
      .out_room_i         (out_room[c]),
      .out_idle_i         (out_idle[c]),
      .out_error_i        (out_error[c]),
      .out_records_i      (out_records[c]),
      .out_overflow_i     (out_overflow[c]),
      .npd_deleted_i      (npd_deleted[c]),
      .below_rmin_i       (below_rmin[c]),
      .births_i           (births[c])
    );

    // Buffer read data is registered behind the macro
    ovf_det_store #(
      .Cfg         (Cfg),
      .ReadLatency (ovf_gate_pkg::DetReadLatency)
    ) u_det_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_buffers[c]),
      .r_min_i            (load_r_min[c]),
      .r_max_i            (load_r_max[c]),
      .load_start_i       (load_start[c]),
      .load_buffer_i      (load_buffer[c]),
      .load_beat_valid_i  (load_beat_valid[c]),
      .load_beat_buffer_i (load_beat_buffer[c]),
      .load_beat_i        (load_beat[c]),
      .load_error_i       (load_error[c]),
      .load_done_o        (load_done[c]),
      .rejected_o         (det_rejected[c]),
      .run_buffer_i       (run_buffer[c]),
      .stored_o           (det_stored[c]),
      .fences_o           (fences[c]),
      .mark_rd_en_i       (mark_rd_en[c]),
      .mark_block_i       (mark_block),
      .marks_o            (marks[c]),
      .rd_en_i            (det_rd_en[c]),
      .rd_addr_i          (det_rd_addr),
      .rd_data_o          (det_rd_data[c])
    );
  end

  ovf_axi_mgr #(
    .Cfg       (Cfg),
    .axi_req_t (axi_req_t),
    .axi_rsp_t (axi_rsp_t)
  ) u_axi_mgr (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .axi_req_o            (axi_req_o),
    .axi_rsp_i            (axi_rsp_i),
    .rd_req_valid_i       (rd_req_valid),
    .rd_req_i             (rd_req),
    .rd_req_ready_o       (rd_req_ready),
    .rd_beat_valid_o      (rd_beat_valid),
    .rd_beat_o            (rd_beat),
    .rd_outstanding_o     (rd_outstanding),
    .wr_req_valid_i       (wr_req_valid),
    .wr_req_i             (wr_req),
    .wr_req_ready_o       (wr_req_ready),
    .wr_beat_valid_i      (wr_beat_valid),
    .wr_beat_i            (wr_beat),
    .wr_beat_ready_o      (wr_beat_ready),
    .wr_resp_valid_o      (wr_resp_valid),
    .wr_resp_error_o      (wr_resp_error),
    .wr_outstanding_o     (wr_outstanding),
    .rd_chk_valid_o       (rd_chk_valid),
    .rd_chk_client_o      (rd_chk_client),
    .rd_chk_addr_o        (rd_chk_addr),
    .rd_chk_last_o        (rd_chk_last),
    .rd_chk_load_o        (rd_chk_load),
    .rd_chk_next_valid_o  (rd_chk_next_valid),
    .rd_chk_next_client_o (rd_chk_next_client),
    .rd_chk_next_addr_o   (rd_chk_next_addr),
    .rd_chk_next_last_o   (rd_chk_next_last),
    .rd_chk_ok_i          (rd_chk_ok),
    .wr_chk_valid_o       (wr_chk_valid),
    .wr_chk_client_o      (wr_chk_client),
    .wr_chk_addr_o        (wr_chk_addr),
    .wr_chk_last_o        (wr_chk_last),
    .wr_chk_load_o        (wr_chk_load),
    .wr_chk_next_valid_o  (wr_chk_next_valid),
    .wr_chk_next_client_o (wr_chk_next_client),
    .wr_chk_next_addr_o   (wr_chk_next_addr),
    .wr_chk_next_last_o   (wr_chk_next_last),
    .wr_chk_ok_i          (wr_chk_ok)
  );

  // PARTITION GUARD
  ovf_part_guard #(
    .Cfg (Cfg)
  ) u_part_guard (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .stage_i              (stage),
    .client_enable_i      (client_enable),
    .frame_busy_i         (frame_busy),
    .desc_valid_i         (desc_valid),
    .rd_outstanding_i     (rd_outstanding),
    .wr_outstanding_i     (wr_outstanding),
    .soft_reset_busy_i    (soft_reset_busy),
    .commit_valid_i       (commit_valid),
    .commit_client_i      (commit_client),
    .commit_ready_o       (commit_ready),
    .active_o             (active),
    .commit_clear_o       (commit_clear),
    .commit_old_o         (commit_old),
    .commit_new_o         (commit_new),
    .rd_chk_load_i        (rd_chk_load),
    .rd_chk_next_valid_i  (rd_chk_next_valid),
    .rd_chk_next_client_i (rd_chk_next_client),
    .rd_chk_next_addr_i   (rd_chk_next_addr),
    .rd_chk_next_last_i   (rd_chk_next_last),
    .rd_chk_ok_o          (rd_chk_ok),
    .wr_chk_load_i        (wr_chk_load),
    .wr_chk_next_valid_i  (wr_chk_next_valid),
    .wr_chk_next_client_i (wr_chk_next_client),
    .wr_chk_next_addr_i   (wr_chk_next_addr),
    .wr_chk_next_last_i   (wr_chk_next_last),
    .wr_chk_ok_o          (wr_chk_ok),
    .read_refused_o       (read_refused),
    .write_refused_o      (write_refused),
    .fault_o              (guard_fault)
  );

  // SCHEDULER
  ovf_sched #(
    .Cfg (Cfg)
  ) u_sched (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .quantum_i       (quantum),
    .weight_i        (weight),
    .has_work_i      (has_work),
    .client_clear_i  (client_clear),
    .step_valid_i    (step_valid),
    .step_req_i      (step_req),
    .step_grant_o    (step_grant),
    .step_done_o     (step_done),
    .step_rsp_o      (step_rsp),
    .eng_valid_o     (eng_valid),
    .eng_req_o       (eng_req),
    .eng_ready_i     (eng_ready),
    .eng_accept_o    (eng_accept),
    .fin_drain_i     (fin_drain),
    .list_busy_i     (list_busy),
    .eng_done_i      (eng_done),
    .eng_rsp_i       (eng_rsp),
    .engine_cycles_o (engine_cycles)
  );

  // MATRIX ENGINE
  ovf_mx_engine #(
    .Cfg (Cfg)
  ) u_mx_engine (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .step_valid_i   (eng_valid),
    .step_req_i     (eng_req),
    .step_ready_o   (eng_ready),
    .step_done_o    (eng_done),
    .step_rsp_o     (eng_rsp),
    .step_start_o   (eng_step_start),
    .step_o         (eng_step),
    .frame_ctx_i    (frame_ctx),
    .trk_valid_o    (eng_trk_valid),
    .trk_req_o      (eng_trk_req),
    .trk_ready_i    (eng_trk_ready),
    .trk_rvalid_i   (trk_rvalid_eng),
    .trk_rdata_i    (trk_rdata),
    .fin_valid_o    (fin_valid),
    .fin_req_o      (fin_req),
    .fin_done_i     (fin_done),
    .fin_rsp_i      (fin_rsp),
    .meas_valid_o   (meas_valid),
    .meas_req_o     (meas_req),
    .meas_ready_i   (meas_ready),
    .meas_done_i    (meas_done),
    .meas_rsp_i     (meas_rsp),
    .res_valid_i    (res_valid),
    .res_i          (res),
    .batch_valid_i  (batch_valid),
    .batch_mask_i   (batch_mask),
    .batch_last_i   (batch_last),
    .batch_ack_o    (batch_ack),
    .dist_valid_o   (dist_valid),
    .dist_o         (lane_dist),
    .gate_done_i    (gate_done),
    .gate_rsp_i     (gate_rsp),
    .birth_det_i    (birth_det)
  );

  // MEASUREMENT UNIT
  ovf_meas #(
    .Cfg (Cfg)
  ) u_meas (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .meas_ctx_i      (meas_ctx),
    .req_valid_i     (meas_valid),
    .req_i           (meas_req),
    .req_ready_o     (meas_ready),
    .rsp_valid_o     (meas_done),
    .rsp_o           (meas_rsp),
    .res_req_valid_i (res_req_valid),
    .res_req_i       (res_req),
    .res_valid_o     (res_valid),
    .res_o           (res)
  );

  // GATING AND ASSOCIATION
  ovf_gate #(
    .Cfg (Cfg)
  ) u_gate (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .frame_ctx_i        (frame_ctx),
    .partition_i        (active),
    .client_clear_i     (client_clear),
    .assoc_start_i      (assoc_start),
    .step_accept_i      (eng_accept),
    .step_next_i        (eng_req),
    .step_start_i       (eng_step_start),
    .step_i             (eng_step),
    .step_done_i        (eng_done),
    .step_rsp_i         (eng_rsp),
    .det_stored_i       (det_stored),
    .fences_i           (fences),
    .mark_rd_en_o       (mark_rd_en),
    .mark_block_o       (mark_block),
    .marks_i            (marks),
    .det_rd_en_o        (det_rd_en),
    .det_rd_addr_o      (det_rd_addr),
    .det_rd_data_i      (det_rd_data),
    .trk_valid_o        (gate_trk_valid),
    .trk_req_o          (gate_trk_req),
    .trk_ready_i        (gate_trk_ready),
    .trk_rvalid_i       (trk_rvalid_gate),
    .trk_rdata_i        (trk_rdata),
    .res_req_valid_o    (res_req_valid),
    .res_req_o          (res_req),
    .batch_valid_o      (batch_valid),
    .batch_mask_o       (batch_mask),
    .batch_last_o       (batch_last),
    .batch_ack_i        (batch_ack),
    .dist_valid_i       (dist_valid),
    .dist_i             (lane_dist),
    .gate_done_o        (gate_done),
    .gate_rsp_o         (gate_rsp),
    .list_busy_o        (list_busy),
    .birth_det_o        (birth_det),
    .slot_valid_i       (slot_valid),
    .slot_live_o        (slot_live),
    .slot_matched_o     (slot_matched),
    .slot_npd_o         (slot_npd),
    .slot_below_rmin_o  (slot_below_rmin),
    .birth_next_valid_o (birth_next_valid),
    .birth_next_o       (birth_next),
    .det_taken_o        (det_taken)
  );

  // TRACK MANAGER
  ovf_track_mgr #(
    .Cfg (Cfg)
  ) u_track_mgr (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .frame_ctx_i      (frame_ctx),
    .partition_i      (active),
    .commit_clear_i   (commit_clear),
    .commit_old_i     (commit_old),
    .commit_new_i     (commit_new),
    .client_clear_i   (client_clear),
    .eng_valid_i      (eng_trk_valid),
    .eng_req_i        (eng_trk_req),
    .eng_ready_o      (eng_trk_ready),
    .eng_rvalid_o     (trk_rvalid_eng),
    .gate_valid_i     (gate_trk_valid),
    .gate_req_i       (gate_trk_req),
    .gate_ready_o     (gate_trk_ready),
    .gate_rvalid_o    (trk_rvalid_gate),
    .rdata_o          (trk_rdata),
    .chk_fault_o      (trk_fault),
    .fin_valid_i      (fin_valid),
    .fin_req_i        (fin_req),
    .fin_done_o       (fin_done),
    .fin_rsp_o        (fin_rsp),
    .fin_drain_o      (fin_drain),
    .slot_valid_o     (slot_valid),
    .free_valid_o     (free_valid),
    .free_slot_o      (free_slot),
    .out_start_i      (out_start),
    .out_room_o       (out_room),
    .out_idle_o       (out_idle),
    .out_error_o      (out_error),
    .out_records_o    (out_records),
    .out_overflow_o   (out_overflow),
    .npd_deleted_o    (npd_deleted),
    .below_rmin_o     (below_rmin),
    .births_o         (births),
    .wr_req_valid_o   (wr_req_valid),
    .wr_req_o         (wr_req),
    .wr_req_ready_i   (wr_req_ready),
    .wr_beat_valid_o  (wr_beat_valid),
    .wr_beat_o        (wr_beat),
    .wr_beat_ready_i  (wr_beat_ready),
    .wr_resp_valid_i  (wr_resp_valid),
    .wr_resp_error_i  (wr_resp_error)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // No step waits for the finish phase of an earlier one
  a_finish_after_drain: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         $rose(fin_valid) |-> !fin_drain);
  a_engine_port_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       eng_trk_valid |-> eng_trk_ready);

  // The engine is idle whenever a step is offered, so a step that is not
  // taken was held back by eng_hold and never reached the engine. Its client
  // may then withdraw it.
  a_offer_to_idle_engine: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                           eng_valid |-> eng_ready);

  // The guard's copies of the AXI check slots follow the slots
  a_rd_slot_copy: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   rd_chk_valid |-> u_part_guard.rd_slot_q.valid
                                   && u_part_guard.rd_slot_q.client == rd_chk_client
                                   && u_part_guard.rd_slot_q.addr == rd_chk_addr
                                   && u_part_guard.rd_slot_q.last == rd_chk_last);
  a_wr_slot_copy: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   wr_chk_valid |-> u_part_guard.wr_slot_q.valid
                                   && u_part_guard.wr_slot_q.client == wr_chk_client
                                   && u_part_guard.wr_slot_q.addr == wr_chk_addr
                                   && u_part_guard.wr_slot_q.last == wr_chk_last);
  a_rd_slot_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   u_part_guard.rd_slot_q.valid == rd_chk_valid);
  a_wr_slot_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   u_part_guard.wr_slot_q.valid == wr_chk_valid);

  // A frame reads its list's count and fences only once the store's copy
  // has caught up with the promotion and the load
  for (genvar c = 0; c < Clients; c++) begin : g_list_checks
    a_list_copy_current: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                          g_client[c].u_frame_ctl.list_in_use
                                          |-> g_client[c].u_det_store.run_copy_current);
  end
`endif

endmodule
