// Unit test of the gate unit with two clients, their detection stores, a track memory model and an engine model.
module tb_gate #(
  parameter bit          Standalone = 1'b1,
  parameter int unsigned Detections = 256
);
  import ovf_pkg::*;
  import tb_f32_pkg::*;

  localparam ovf_cfg_t Cfg = '{
    Clients:         2,
    Tracks:          64,
    Detections:      Detections,
    Lanes:           8,
    DescQueueDepth:  4,
    ComplQueueDepth: 4,
    AxiAddrWidth:    40,
    AxiIdWidth:      4
  };
  localparam int unsigned Clients   = 2;
  localparam int unsigned Tracks    = 64;
  localparam int unsigned MaxCycles = 400000;
  localparam string       TestName  = "tb_gate";
  localparam real         Far       = 1000.0;
  localparam int unsigned EngineLatency = 12;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  bit   done;

  // BINARY32 HELPERS
  function automatic real real_of(logic [31:0] bits);
    logic [63:0] wide;
    if (bits[30:0] == '0) return 0.0;
    wide = {bits[31], 11'(bits[30:23]) - 11'd127 + 11'd1023, bits[22:0], 29'd0};
    return $bitstoreal(wide);
  endfunction

  // DUT SIGNALS
  ovf_frame_ctx_t           frame_ctx [Clients];
  ovf_partition_t           partition [Clients];
  logic [Clients-1:0]       client_clear;
  logic [Clients-1:0]       assoc_start;
  logic                     step_accept;
  ovf_step_req_t            step_next;
  logic                     step_start;
  ovf_step_req_t            step;
  logic                     step_done;
  ovf_step_rsp_t            step_rsp;
  logic [DetCountWidth-1:0] det_stored [Clients];
  f32_t                     fences [Clients][FencesPerClient];
  logic [Clients-1:0]       mark_rd_en;
  logic [FenceIndexWidth-1:0] mark_block;
  f32_t                     marks [Clients][MarksPerFence];
  logic [Clients-1:0]       det_rd_en;
  logic [DetWidth-1:0]      det_rd_addr;
  ovf_det_t                 det_rd_data [Clients];
  logic                     trk_valid;
  ovf_trk_req_t             trk_req;
  logic                     trk_ready;
  logic                     trk_rvalid;
  logic [TrackRowWidth-1:0] trk_rdata;
  logic                     res_req_valid;
  ovf_residual_req_t        res_req;
  logic                     batch_valid;
  logic [NumLanes-1:0]      batch_mask;
  logic                     batch_last;
  logic                     batch_ack;
  logic                     dist_valid;
  f32_t                     distances [NumLanes];
  logic                     gate_done;
  ovf_gate_rsp_t            gate_rsp;
  logic                     list_busy;
  ovf_det_t                 birth_det;
  logic [Tracks-1:0]        slot_live;
  logic [Tracks-1:0]        slot_matched;
  logic [Tracks-1:0]        slot_npd;
  logic [Tracks-1:0]        slot_below_rmin;
  logic [Tracks-1:0]        slot_valid;
  logic [Clients-1:0]       birth_next_valid;
  logic [DetWidth-1:0]      birth_next [Clients];
  logic [DetCountWidth-1:0] det_taken [Clients];

  logic [Clients-1:0]       load_start;
  logic [Clients-1:0]       load_beat_valid;
  logic [63:0]              load_beat [Clients];
  logic [Clients-1:0]       load_done;
  logic [DetCountWidth-1:0] det_rejected [Clients];

  // The store is cleared with its client, as at the top level
  for (genvar c = 0; c < Clients; c++) begin : g_store
    ovf_det_store #(
      .Cfg         (Cfg),
      .ReadLatency (ovf_gate_pkg::DetReadLatency)
    ) u_det_store (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .clear_i            (ovf_buffer_mask_t'(client_clear[c])),
      .r_min_i            (frame_ctx[c].params.r_min),
      .r_max_i            (frame_ctx[c].params.r_max),
      .load_start_i       (load_start[c]),
      .load_buffer_i      ('0),
      .load_beat_valid_i  (load_beat_valid[c]),
      .load_beat_buffer_i ('0),
      .load_beat_i        (load_beat[c]),
      .load_error_i       (1'b0),
      .load_done_o        (load_done[c]),
      .run_buffer_i       ('0),
      .stored_o           (det_stored[c]),
      .rejected_o         (det_rejected[c]),
      .fences_o           (fences[c]),
      .mark_rd_en_i       (mark_rd_en[c]),
      .mark_block_i       (mark_block),
      .marks_o            (marks[c]),
      .rd_en_i            (det_rd_en[c]),
      .rd_addr_i          (det_rd_addr),
      .rd_data_o          (det_rd_data[c])
    );
  end

  ovf_gate #(
    .Cfg (Cfg)
  ) dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .frame_ctx_i        (frame_ctx),
    .partition_i        (partition),
    .client_clear_i     (client_clear),
    .assoc_start_i      (assoc_start),
    .step_accept_i      (step_accept),
    .step_next_i        (step_next),
    .step_start_i       (step_start),
    .step_i             (step),
    .step_done_i        (step_done),
    .step_rsp_i         (step_rsp),
    .det_stored_i       (det_stored),
    .fences_i           (fences),
    .mark_rd_en_o       (mark_rd_en),
    .mark_block_o       (mark_block),
    .marks_i            (marks),
    .det_rd_en_o        (det_rd_en),
    .det_rd_addr_o      (det_rd_addr),
    .det_rd_data_i      (det_rd_data),
    .trk_valid_o        (trk_valid),
    .trk_req_o          (trk_req),
    .trk_ready_i        (trk_ready),
    .trk_rvalid_i       (trk_rvalid),
    .trk_rdata_i        (trk_rdata),
    .res_req_valid_o    (res_req_valid),
    .res_req_o          (res_req),
    .batch_valid_o      (batch_valid),
    .batch_mask_o       (batch_mask),
    .batch_last_o       (batch_last),
    .batch_ack_i        (batch_ack),
    .dist_valid_i       (dist_valid),
    .dist_i             (distances),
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

  // CLOCK, WATCHDOG AND CHECKS
  `include "ovf_tb_unit_nested.svh"

  // SCENE
  // Detection tags travel in the Doppler field, so the engine model can tell
  // which detection a residual belongs to. Slots of the two clients are
  // disjoint, so pair distances are keyed by slot and tag.
  real    det_range [Clients][$];
  int     det_stored_index [Clients][$];   // list index of each stored detection
  real    gamma [Clients];
  real    pair_dist [int][int];            // slot, tag
  bit     track_npd [Tracks];
  bit     track_below [Tracks];
  int     track_list [Clients][$];

  function automatic real distance_of(int slot, int tag);
    if (pair_dist.exists(slot) && pair_dist[slot].exists(tag)) return pair_dist[slot][tag];
    return Far;
  endfunction

  // TRACK MEMORY MODEL
  // Ready drops at random and in long stretches, as when the engine holds the port.
  logic [TrackRowWidth-1:0] track_mem [Tracks * RowsPerSlot];
  logic [TrackRowWidth-1:0] rdata_pipe [2];
  logic                     rvalid_pipe [2];
  int                       ready_percent;
  int                       busy_percent;
  int                       busy_left;
  int                       busy_cycles;
  bit                       held_valid;
  ovf_trk_req_t             held_req;

  always @(posedge clk) begin
    if (busy_left > 0) begin
      busy_left--;
      busy_cycles++;
      trk_ready <= 1'b0;
    end else begin
      if ($urandom_range(99) < busy_percent) busy_left = $urandom_range(30, 5);
      trk_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && held_valid) begin
      check(trk_valid && trk_req == held_req, "track request dropped or changed while stalled");
    end
    held_valid <= trk_valid && !trk_ready;
    held_req   <= trk_req;
  end

  always @(posedge clk) begin
    rvalid_pipe[1] <= rvalid_pipe[0];
    rdata_pipe[1]  <= rdata_pipe[0];
    rvalid_pipe[0] <= 1'b0;
    if (trk_valid && trk_ready) begin
      automatic int row = int'(trk_req.slot) * RowsPerSlot + int'(trk_req.row);
      check(int'(trk_req.client) < Clients && trk_req.slot >= partition[trk_req.client].first
            && trk_req.slot <= partition[trk_req.client].last,
            $sformatf("track access of client %0d to slot %0d", trk_req.client, trk_req.slot));
      check(trk_req.client == step.client, "track access for another client than the step");
      if (trk_req.write) begin
        for (int w = 0; w < 4; w++) begin
          if (trk_req.word_mask[w]) track_mem[row][32*w+:32] <= trk_req.wdata[32*w+:32];
        end
      end else begin
        rvalid_pipe[0] <= 1'b1;
        rdata_pipe[0]  <= track_mem[row];
      end
    end
  end

  assign trk_rvalid = rvalid_pipe[1];
  assign trk_rdata  = rdata_pipe[1];

  function automatic logic [31:0] track_word(int slot, int word);
    return track_mem[slot * RowsPerSlot + word / 4][32*(word%4)+:32];
  endfunction

  task automatic set_track(input int client, input int slot, input real lo, input real hi,
                           input bit npd, input bit below);
    track_npd[slot]   = npd;
    track_below[slot] = below;
    slot_valid[slot]  = 1'b1;
    track_list[client].push_back(slot);
    for (int r = 0; r < RowsPerSlot; r++) track_mem[slot * RowsPerSlot + r] = '0;
    track_mem[slot * RowsPerSlot + RecRHat / 4][31:0]  = f32((lo + hi) / 2.0);
    track_mem[slot * RowsPerSlot + RecWinLo / 4][31:0]  = f32(lo);
    track_mem[slot * RowsPerSlot + RecWinLo / 4][63:32] = f32(hi);
  endtask

  // RESIDUAL PIPELINE AND ENGINE MODEL
  // Two latch sets as in the engine: a residual for lane 0 (or all lanes)
  // opens the next set, and the ack of batch k takes set k mod 2.
  f32_t [2:0] latch [2][NumLanes];
  bit         set_busy [2];
  int         open_set;
  int         ack_set;
  int         res_due[$];
  int         res_set[$];
  ovf_residual_req_t res_queue[$];
  int         dist_due[$];
  f32_t [NumLanes-1:0] dist_queue[$];
  int         residuals_seen;
  int         update_residuals;
  f32_t [2:0] update_z;
  int         batches_seen;

  always @(posedge clk) begin
    batch_ack  <= 1'b0;
    dist_valid <= 1'b0;

    if (step_start && step.kind inside {StepGate, StepUpdate}) begin
      open_set = 1;
      ack_set  = 0;
      set_busy = '{default: 1'b0};
    end

    // Outputs are sampled only out of reset, because they start from random values
    if (rst_n && res_req_valid) begin
      if (res_req.all_lanes || res_req.lane == '0) begin
        open_set = 1 - open_set;
        check(!set_busy[open_set], $sformatf("residual opens latch set %0d before its batch was taken",
                                             open_set));
        set_busy[open_set] = 1'b1;
      end
      res_queue.push_back(res_req);
      res_due.push_back(cycle + ResidualLatency);
      res_set.push_back(open_set);
      residuals_seen++;
      if (res_req.all_lanes) begin
        update_residuals++;
        update_z = res_req.z;
      end
    end
    if (res_due.size() != 0 && res_due[0] <= cycle) begin
      automatic ovf_residual_req_t r = res_queue.pop_front();
      automatic int set = res_set.pop_front();
      void'(res_due.pop_front());
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (r.all_lanes || LaneWidth'(lane) == r.lane) latch[set][lane] = r.z;
      end
    end

    // The batch is copied and acknowledged, its distances follow later
    if (rst_n && batch_valid && !batch_ack && $urandom_range(3) == 0) begin
      automatic f32_t [NumLanes-1:0] d;
      batch_ack <= 1'b1;
      batches_seen++;
      check(set_busy[ack_set], "batch presented without its residuals");
      foreach (res_set[i]) begin
        check(res_set[i] != ack_set, "batch presented before its residuals landed");
      end
      set_busy[ack_set] = 1'b0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        automatic int tag = int'(real_of(latch[ack_set][lane][2]));
        d[lane] = f32(distance_of(int'(step.slot), tag));
      end
      ack_set = 1 - ack_set;
      if (step.kind == StepGate) begin
        dist_queue.push_back(d);
        dist_due.push_back(cycle + EngineLatency + $urandom_range(4));
      end
    end
    if (dist_due.size() != 0 && dist_due[0] <= cycle) begin
      automatic f32_t [NumLanes-1:0] d = dist_queue.pop_front();
      void'(dist_due.pop_front());
      for (int lane = 0; lane < NumLanes; lane++) distances[lane] <= d[lane];
      dist_valid <= 1'b1;
    end
  end

  // ENGINE ARBITRATION
  // One step at a time, strictly alternating while both clients wait.
  bit engine_busy;
  int engine_last;
  bit engine_wants [Clients];
  int client_switches;

  task automatic engine_get(input int client);
    engine_wants[client] = 1'b1;
    while (engine_busy || (engine_last == client && engine_wants[1 - client])) @(posedge clk);
    engine_busy          = 1'b1;
    engine_wants[client] = 1'b0;
    if (engine_last != client) client_switches++;
    engine_last = client;
  endtask

  // STEP DRIVER
  int det_reads [Clients];

  always @(posedge clk) begin
    for (int c = 0; c < Clients; c++) begin
      if (det_rd_en[c]) det_reads[c]++;
    end
  end

  task automatic run_step(input int client, input ovf_step_e kind, input int slot,
                          input bit first, input bit rescan, input bit matched, input int det,
                          output ovf_gate_rsp_t rsp);
    ovf_step_req_t req;
    engine_get(client);
    req = '{kind: kind, client: ClientWidth'(client), slot: SlotWidth'(slot),
            det: DetWidth'(det), first: first, rescan: rescan,
            matched: matched, npd: 1'b0, below_rmin: 1'b0};

    // The engine accepts an ASSOC step only once the last GATE list is written
    if (kind == StepAssoc) begin
      @(negedge clk);
      while (list_busy) @(negedge clk);
    end
    step_accept <= 1'b1;
    step_next   <= req;
    @(posedge clk);
    step_accept <= 1'b0;
    step        <= req;
    step_start  <= 1'b1;
    @(posedge clk);
    step_start <= 1'b0;
    rsp = '0;
    if (kind == StepPredict) begin
      step_rsp <= '{cycles: 16'd10, npd: track_npd[slot], below_rmin: track_below[slot],
                    default: '0};
    end else if (kind != StepUpdate || matched) begin
      while (!gate_done) @(posedge clk);
      rsp = gate_rsp;
      step_rsp <= '{cycles: 16'd10, gate_more: gate_rsp.more, assoc_more: gate_rsp.more,
                    rescan: gate_rsp.rescan, rescan_slot: gate_rsp.slot,
                    proposals: gate_rsp.proposals, default: '0};
    end
    @(posedge clk);
    step_done <= 1'b1;
    @(posedge clk);
    step_done   <= 1'b0;
    engine_busy = 1'b0;
  endtask

  task automatic pulse_assoc_start(input int client);
    assoc_start[client] <= 1'b1;
    @(posedge clk);
    assoc_start[client] <= 1'b0;
    @(posedge clk);
  endtask

  task automatic pulse_client_clear(input int client);
    client_clear[client] <= 1'b1;
    @(posedge clk);
    client_clear[client] <= 1'b0;
  endtask

  task automatic predict(input int client);
    ovf_gate_rsp_t rsp;
    for (int k = 0; k < track_list[client].size(); k++) begin
      run_step(client, StepPredict, track_list[client][k], 1'b0, 1'b0, 1'b0, 0, rsp);
    end
  endtask

  // GATE pass, then ASSOC steps with rescans, as the frame control runs them
  int gate_steps_of [Tracks];
  int reads_of [Tracks];
  int rescans_of [Tracks];
  int rescan_batches_of [Tracks];
  int assoc_steps;
  int proposals;

  task automatic scan(input int client, input int slot, input bit rescan);
    ovf_gate_rsp_t rsp;
    automatic bit first = 1'b1;
    do begin
      run_step(client, StepGate, slot, first, rescan, 1'b0, 0, rsp);
      gate_steps_of[slot]++;
      first = 1'b0;
    end while (rsp.more);
  endtask

  task automatic associate(input int client, output int steps);
    ovf_gate_rsp_t rsp;
    pulse_assoc_start(client);
    for (int k = 0; k < track_list[client].size(); k++) begin
      automatic int slot = track_list[client][k];
      if (slot_live[slot]) begin
        automatic int reads_before = det_reads[client];
        scan(client, slot, 1'b0);
        reads_of[slot] = det_reads[client] - reads_before;
      end
    end
    steps = 0;
    do begin
      run_step(client, StepAssoc, int'(partition[client].first), 1'b0, 1'b0, 1'b0, 0, rsp);
      steps++;
      proposals += int'(rsp.proposals);
      check(rsp.proposals <= ProposalWidth'(ovf_gate_pkg::MaxProposals), "ASSOC step over its proposal limit");
      if (rsp.rescan) begin
        automatic int slot = int'(rsp.slot);
        automatic int batches_before = batches_seen;
        check(rsp.more, "a rescan ends the ASSOC pass");
        check(!slot_matched[slot], $sformatf("slot %0d rescans while it holds", slot));
        rescans_of[slot]++;
        scan(client, slot, 1'b1);
        rescan_batches_of[slot] += batches_seen - batches_before;
      end
    end while (rsp.more);
    assoc_steps += steps;
  endtask

  // REFERENCE MATCHING
  // Greedy over the passing pairs in order of (distance, slot, list index).
  int expect_det_of_slot [Tracks];   // stored position, -1 for none
  bit expect_det_matched [Clients][int];

  task automatic greedy(input int client);
    bit slot_taken [Tracks];
    bit det_taken [int];
    for (int k = 0; k < track_list[client].size(); k++) expect_det_of_slot[track_list[client][k]] = -1;
    forever begin
      automatic real best_d = Far;
      automatic int  best_s = -1;
      automatic int  best_p = -1;
      for (int k = 0; k < track_list[client].size(); k++) begin
        automatic int s = track_list[client][k];
        if (track_npd[s] || track_below[s] || slot_taken[s]) continue;
        for (int p = 0; p < det_range[client].size(); p++) begin
          automatic real d = distance_of(s, det_stored_index[client][p]);
          if (det_taken.exists(p) || d > gamma[client]) continue;
          if (d < best_d || (d == best_d && (s < best_s || (s == best_s && p < best_p)))) begin
            best_d = d;
            best_s = s;
            best_p = p;
          end
        end
      end
      if (best_s < 0) break;
      slot_taken[best_s]         = 1'b1;
      det_taken[best_p]          = 1'b1;
      expect_det_of_slot[best_s] = best_p;
    end
    expect_det_matched[client] = det_taken;
  endtask

  // The held entry of each matched track comes back in its UPDATE step
  task automatic check_pairs(input int client);
    ovf_gate_rsp_t rsp;
    for (int k = 0; k < track_list[client].size(); k++) begin
      automatic int slot = track_list[client][k];
      automatic int expect_pos = expect_det_of_slot[slot];
      check(slot_matched[slot] == (expect_pos >= 0),
            $sformatf("client %0d slot %0d matched %0d, expected detection %0d", client, slot,
                      slot_matched[slot], expect_pos));
      if (expect_pos >= 0 && slot_matched[slot]) begin
        run_step(client, StepUpdate, slot, 1'b0, 1'b0, 1'b1, 0, rsp);
        check(rsp.det_index == 32'(det_stored_index[client][expect_pos]),
              $sformatf("cycle %0d client %0d slot %0d took list index %0d, expected %0d", cycle, client, slot,
                        rsp.det_index, det_stored_index[client][expect_pos]));
        check(rsp.distance == f32(distance_of(slot, det_stored_index[client][expect_pos])),
              $sformatf("slot %0d match distance %h", slot, rsp.distance));
      end
    end
  endtask

  // Birth candidates in buffer order, skipping the expected matches. Each
  // BIRTH step marks its detection, so the next candidate follows.
  task automatic check_birth_candidates(input int client, input int free_slot);
    ovf_gate_rsp_t rsp;
    for (int p = 0; p < det_range[client].size(); p++) begin
      if (expect_det_matched[client].exists(p)) continue;
      repeat (3) @(posedge clk);
      check(birth_next_valid[client] && birth_next[client] == DetWidth'(p),
            $sformatf("client %0d birth candidate %0d valid %0d, expected %0d", client,
                      birth_next[client], birth_next_valid[client], p));
      run_step(client, StepBirth, free_slot, 1'b0, 1'b0, 1'b0, int'(birth_next[client]), rsp);
      check(rsp.det_index == 32'(p) && birth_det.index == DetWidth'(p)
            && birth_det.range == f32(det_range[client][p]),
            $sformatf("client %0d BIRTH detection %0d", client, rsp.det_index));
    end
    repeat (3) @(posedge clk);
    check(!birth_next_valid[client],
          $sformatf("client %0d has a birth candidate after the last detection", client));
    check(det_taken[client] == DetCountWidth'(det_range[client].size()),
          $sformatf("client %0d took %0d detections", client, det_taken[client]));
  endtask

  // LOAD
  task automatic load_list(input int client);
    @(posedge clk);
    load_start[client] <= 1'b1;
    @(posedge clk);
    load_start[client] <= 1'b0;
    det_stored_index[client].delete();
    for (int i = 0; i < det_range[client].size(); i++) begin
      det_stored_index[client].push_back(i);
      load_beat_valid[client] <= 1'b1;
      load_beat[client]       <= {32'h0, f32(det_range[client][i])};
      @(posedge clk);
      load_beat[client] <= {32'h0, f32(real'(i))};
      @(posedge clk);
    end
    load_beat_valid[client] <= 1'b0;
    @(posedge clk);
    while (!load_done[client]) @(posedge clk);
    check(det_stored[client] == DetCountWidth'(det_range[client].size()),
          $sformatf("client %0d stored count %0d", client, det_stored[client]));
  endtask

  // SCENES
  int wall_first [Clients];
  int tail_first [Clients];

  // Client 0: slots 0 to 31, gamma 16
  task automatic scene_0();
    gamma[0] = 16.0;
    det_range[0].push_back(0.8);                                    // 0: near the sensor
    for (int i = 0; i < 10; i++) det_range[0].push_back(10.0 + i);  // 1 to 10
    wall_first[0] = det_range[0].size();
    for (int i = 0; i < 200; i++) det_range[0].push_back(50.0);     // a wall
    tail_first[0] = det_range[0].size();
    det_range[0].push_back(60.0);
    det_range[0].push_back(61.0);

    set_track(0, 3, 9.5, 13.5, 0, 0);      // A gates d1 and d2, B only d2
    set_track(0, 5, 9.5, 13.5, 0, 0);
    pair_dist[3][1] = 1.0;
    pair_dist[3][2] = 2.0;
    pair_dist[5][2] = 3.0;
    set_track(0, 7, 12.5, 15.5, 0, 0);     // equal distance to one detection
    set_track(0, 9, 12.5, 15.5, 0, 0);
    pair_dist[7][4] = 4.0;
    pair_dist[9][4] = 4.0;
    set_track(0, 10, -1.5, 4.5, 0, 0);     // lower edge below zero
    pair_dist[10][0] = 0.5;
    set_track(0, 20, 59.5, 62.0, 0, 0);    // behind the wall
    pair_dist[20][tail_first[0] + 1] = 5.0;
    set_track(0, 21, 49.0, 51.0, 0, 0);    // on the wall, several GATE steps
    pair_dist[21][wall_first[0] + 150] = 2.5;
    pair_dist[21][wall_first[0] + 3]   = 9.0;
    set_track(0, 30, 9.5, 13.5, 1, 0);     // not positive definite, takes no part
    pair_dist[30][3] = 0.1;
    set_track(0, 31, 14.5, 16.5, 0, 0);    // passes but loses its detection
    pair_dist[31][6] = 8.0;
    pair_dist[7][6]  = 7.0;
  endtask

  // Client 1: slots 32 to 63, gamma 8, list indices overlap those of client 0
  task automatic scene_1();
    gamma[1] = 8.0;
    for (int i = 0; i < 10; i++) det_range[1].push_back(10.5 + i);  // 0 to 9
    wall_first[1] = det_range[1].size();
    for (int i = 0; i < 100; i++) det_range[1].push_back(30.0);     // a wall
    tail_first[1] = det_range[1].size();
    det_range[1].push_back(35.0);
    det_range[1].push_back(36.0);

    set_track(1, 33, 9.5, 13.5, 0, 0);     // second round after 35 takes d1
    set_track(1, 35, 9.5, 13.5, 0, 0);
    pair_dist[33][0] = 2.0;
    pair_dist[33][1] = 1.0;
    pair_dist[35][0] = 1.5;
    pair_dist[35][1] = 0.5;
    set_track(1, 36, 9.5, 13.0, 0, 0);     // same list index as client 0 takes
    pair_dist[36][2] = 3.0;
    set_track(1, 40, 29.0, 31.0, 0, 0);    // on the wall
    pair_dist[40][wall_first[1] + 70] = 2.0;
    set_track(1, 41, 34.0, 36.5, 0, 0);    // would pass the gamma of client 0
    pair_dist[41][tail_first[1]] = 10.0;
    set_track(1, 44, 35.5, 36.5, 0, 0);
    pair_dist[44][tail_first[1] + 1] = 7.5;
    set_track(1, 42, 9.5, 13.5, 1, 0);     // not positive definite
    pair_dist[42][0] = 0.1;
    set_track(1, 43, 9.5, 13.5, 0, 1);     // below r_min
    pair_dist[43][0] = 0.2;
    set_track(1, 63, 14.0, 16.0, 0, 0);    // last slot of the range
    pair_dist[63][4] = 1.0;
  endtask

  // LIST SCENES OF CLIENT 0
  // Each scene clears the client and starts again with its own tracks and
  // detections, gamma 16, on a partition of all 64 slots.
  task automatic new_scene();
    pulse_client_clear(0);
    @(posedge clk);
    for (int k = 0; k < track_list[0].size(); k++) begin
      pair_dist.delete(track_list[0][k]);
      slot_valid[track_list[0][k]] = 1'b0;
    end
    track_list[0].delete();
    det_range[0].delete();
    foreach (rescans_of[s]) rescans_of[s] = 0;
    foreach (rescan_batches_of[s]) rescan_batches_of[s] = 0;
  endtask

  task automatic run_scene(output int steps);
    load_list(0);
    predict(0);
    associate(0, steps);
    greedy(0);
    check_pairs(0);
  endtask

  // Every entry of a truncated list is taken by a nearer track, so the
  // track rescans above its last key and takes the 33rd detection.
  task automatic scene_rescan();
    localparam int K = ovf_gate_pkg::ListSize;
    localparam int T = K + 1;
    localparam int O = K + 2;
    int steps;
    new_scene();
    for (int d = 0; d < K + 4; d++) det_range[0].push_back(10.0 + 0.25 * d);
    for (int s = 0; s < K; s++) begin
      set_track(0, s, 9.5, 20.0, 0, 0);
      pair_dist[s][s] = 0.05;
      pair_dist[T][s] = 1.0 + 0.125 * s;
    end
    set_track(0, T, 9.5, 20.0, 0, 0);
    set_track(0, O, 9.5, 20.0, 0, 0);
    pair_dist[T][K]     = 6.0;
    pair_dist[T][K + 1] = 6.5;
    pair_dist[O][K]     = 6.25;
    pair_dist[O][K + 1] = 7.0;
    run_scene(steps);
    check(expect_det_of_slot[T] == K && expect_det_of_slot[O] == K + 1, "reference of the rescan");
    check(rescans_of[T] == 1 && rescan_batches_of[T] != 0,
          $sformatf("truncated track rescanned %0d times", rescans_of[T]));
    check(rescans_of[O] == 0, "a list of two entries rescanned");
  endtask

  // Equal distances go to the lower slot, then to the lower list index
  task automatic scene_ties();
    localparam int N = 20;
    int steps;
    new_scene();
    for (int d = 0; d < N + 3; d++) det_range[0].push_back(10.0 + 0.25 * d);
    for (int s = 10; s <= 10 + N; s++) begin
      set_track(0, s, 9.5, 16.0, 0, 0);
      pair_dist[s][0] = 1.0;
      for (int d = 1; d <= N + 1; d++) pair_dist[s][d] = 2.0;
    end
    run_scene(steps);
    for (int k = 0; k <= N; k++) begin
      check(expect_det_of_slot[10 + k] == k, $sformatf("reference of the tie of slot %0d", 10 + k));
    end
  endtask

  // A full list of exactly 32 that runs out ends without a rescan, one of
  // 33 passing pairs rescans.
  task automatic scene_list_size();
    localparam int K = ovf_gate_pkg::ListSize;
    localparam int P = 40;
    localparam int Q = 41;
    int steps;
    new_scene();
    for (int k = 0; k <= K; k++) det_range[0].push_back(20.0 + 0.5 * k);
    for (int k = 0; k < K; k++) begin
      set_track(0, k, 19.5, 21.0 + 0.5 * K, 0, 0);
      pair_dist[k][k] = 0.1;
      pair_dist[P][k] = 1.0 + 0.25 * real'((3 * k) % K);
      pair_dist[Q][k] = 1.0 + 0.25 * real'((5 * k + 1) % K);
    end
    set_track(0, P, 19.5, 21.0 + 0.5 * K, 0, 0);
    set_track(0, Q, 19.5, 21.0 + 0.5 * K, 0, 0);
    pair_dist[Q][K] = 15.0;
    run_scene(steps);
    check(expect_det_of_slot[P] == -1 && expect_det_of_slot[Q] == K, "reference of the list sizes");
    check(rescans_of[P] == 0, "a list of exactly 32 entries rescanned");
    check(rescans_of[Q] == 1, "a list of 33 passing pairs did not rescan");
  endtask

  // One track and one detection, a track with no passing pair, and a frame
  // whose tracks are all flagged
  task automatic scene_edges();
    int steps;
    new_scene();
    det_range[0].push_back(12.0);
    set_track(0, 17, 11.0, 13.0, 0, 0);
    pair_dist[17][0] = 3.0;
    run_scene(steps);
    check(expect_det_of_slot[17] == 0, "reference of one track and one detection");

    new_scene();
    det_range[0].push_back(12.0);
    det_range[0].push_back(12.5);
    set_track(0, 4, 11.0, 13.0, 0, 0);
    set_track(0, 5, 11.0, 13.0, 0, 0);
    pair_dist[4][0] = 20.0;
    pair_dist[5][1] = 2.0;
    run_scene(steps);
    check(expect_det_of_slot[4] == -1 && expect_det_of_slot[5] == 1, "reference of the empty list");

    new_scene();
    for (int d = 0; d < 8; d++) det_range[0].push_back(12.0 + d);
    for (int s = 0; s < 8; s++) begin
      set_track(0, 2 * s, 11.0, 20.0, s % 2 == 0, s % 2 == 1);
      pair_dist[2 * s][s] = 1.0;
    end
    run_scene(steps);
    check(steps == 1, $sformatf("flagged tracks took %0d ASSOC steps", steps));
  endtask

  // Every track prefers the lowest detection, which the lower slots hold
  // at a smaller distance, so track k takes detection k after k refusals.
  // The proposals run past several ASSOC steps, and tracks from slot 32 on
  // see their truncated lists taken and rescan.
  task automatic scene_chain();
    localparam int N = 48;
    int steps;
    new_scene();
    for (int d = 0; d < N; d++) det_range[0].push_back(10.0 + 0.25 * d);
    for (int s = 0; s < N; s++) begin
      set_track(0, s, 9.5, 23.0, 0, 0);
      for (int d = 0; d < N; d++) pair_dist[s][d] = 1.0 + 0.25 * real'(d) + 0.0625 * real'(s);
    end
    run_scene(steps);
    for (int s = 0; s < N; s++) begin
      check(expect_det_of_slot[s] == s, $sformatf("reference of the chain at slot %0d", s));
      check(rescans_of[s] == ((s >= ovf_gate_pkg::ListSize) ? 1 : 0),
            $sformatf("chain slot %0d rescanned %0d times", s, rescans_of[s]));
    end
    check(steps > N * (N - 1) / 2 / ovf_gate_pkg::MaxProposals,
          $sformatf("the chain took %0d ASSOC steps", steps));
  endtask

  // A detection held in one frame is contested by another slot in the
  // next. The old holder entry stays in the store but counts no more.
  task automatic scene_held_again();
    int steps;
    new_scene();
    for (int d = 0; d < 16; d++) det_range[0].push_back(10.0 + 0.25 * d);
    set_track(0, 40, 9.5, 14.5, 0, 0);
    set_track(0, 41, 9.5, 14.5, 0, 0);
    pair_dist[40][12] = 0.5;
    run_scene(steps);
    check(expect_det_of_slot[40] == 12 && expect_det_of_slot[41] == -1,
          "reference of the first frame");
    pair_dist[40][12] = 20.0;
    pair_dist[41][12] = 2.0;
    run_scene(steps);
    check(expect_det_of_slot[40] == -1 && expect_det_of_slot[41] == 12,
          "reference of the second frame");
    repeat (3) @(posedge clk);
    check(birth_next_valid[0] && birth_next[0] == DetWidth'(0),
          $sformatf("birth candidate %0d after the second frame", birth_next[0]));
  endtask

  int random_steps;
  int random_rescans;

  // Windows up to the whole list, distances from a short set for ties
  task automatic scene_random();
    int steps;
    new_scene();
    for (int d = 0; d < 96; d++) det_range[0].push_back(10.0 + 0.5 * d);
    for (int s = 0; s < 64; s++) begin
      automatic int  first = (s % 4 == 0) ? $urandom_range(20) : $urandom_range(80);
      automatic int  width = (s % 4 == 0) ? $urandom_range(95, 40) : $urandom_range(14, 2);
      automatic int  last  = (first + width > 95) ? 95 : first + width;
      automatic bit  npd   = $urandom_range(19) == 0;
      automatic bit  below = !npd && $urandom_range(19) == 0;
      if ($urandom_range(7) == 0) continue;
      set_track(0, s, 9.75 + 0.5 * first, 10.25 + 0.5 * last, npd, below);
      for (int d = first; d <= last; d++) begin
        automatic int pick = $urandom_range(9);
        if (pick < 8) begin
          pair_dist[s][d] = 0.5 * real'($urandom_range(16, 1));
        end else if (pick == 8) begin
          pair_dist[s][d] = 20.0;
        end
      end
    end
    run_scene(steps);
    random_steps += steps;
    foreach (rescans_of[s]) random_rescans += rescans_of[s];
  endtask

  // A list of the full detection count, whose last block of 32 is partial
  // unless the count is a multiple of 32. Windows lie in that block, across
  // its fence, on the last detection, above the list and over all of it.
  // Every detection that no track holds is then born in list order.
  function automatic real full_range(int d);
    return 10.0 + 0.125 * real'(d);
  endfunction

  task automatic scene_full();
    localparam int N    = Detections;
    localparam int Last = (N - 1) / FenceStride * FenceStride;   // first of the last block
    localparam real Half = 0.0625;
    int steps;
    new_scene();
    foreach (gate_steps_of[s]) gate_steps_of[s] = 0;
    for (int d = 0; d < N; d++) det_range[0].push_back(full_range(d));

    set_track(0, 0, full_range(Last) - Half, full_range(N - 1) + Half, 0, 0);
    pair_dist[0][N - 1] = 1.0;
    pair_dist[0][N - 6] = 4.0;
    set_track(0, 1, full_range(Last - 3) - Half, full_range(Last + 2) + Half, 0, 0);
    pair_dist[1][Last - 2] = 3.0;
    pair_dist[1][Last + 1] = 2.0;
    set_track(0, 2, full_range(N - 4) - Half, full_range(N - 2) + Half, 0, 0);
    pair_dist[2][N - 3] = 1.5;
    set_track(0, 3, full_range(N - 1), full_range(N - 1), 0, 0);
    pair_dist[3][N - 1] = 0.5;
    set_track(0, 4, full_range(N - 1) + 0.5, full_range(N - 1) + 2.0, 0, 0);
    set_track(0, 5, 9.5, full_range(N - 1) + 1.0, 0, 0);
    pair_dist[5][N - 2] = 2.5;
    pair_dist[5][0]     = 6.0;
    run_scene(steps);

    check(expect_det_of_slot[0] == N - 6 && expect_det_of_slot[1] == Last + 1
          && expect_det_of_slot[2] == N - 3 && expect_det_of_slot[3] == N - 1
          && expect_det_of_slot[4] == -1 && expect_det_of_slot[5] == N - 2,
          "reference of the full list");
    $display("full list of %0d: reads of the windows %0d %0d %0d %0d %0d, GATE steps over the list %0d",
             N, reads_of[0], reads_of[1], reads_of[2], reads_of[3], reads_of[4], gate_steps_of[5]);

    // Entries in the window, one below, one above and two in flight
    check(reads_of[0] <= N - Last + 4, $sformatf("last block window read %0d entries", reads_of[0]));
    check(reads_of[1] <= 6 + 4, $sformatf("window across the last fence read %0d entries",
                                          reads_of[1]));
    check(reads_of[2] <= 3 + 4, $sformatf("window of three read %0d entries", reads_of[2]));
    check(reads_of[3] <= 1 + 4, $sformatf("window of the last detection read %0d entries",
                                          reads_of[3]));
    check(reads_of[4] <= 4, $sformatf("window above the list read %0d entries", reads_of[4]));
    check(gate_steps_of[5] >= (N + 31) / 32, $sformatf("window over the list ran %0d GATE steps",
                                                       gate_steps_of[5]));
    check_birth_candidates(0, 60);
  endtask

  // TEST
  initial begin
    ovf_gate_rsp_t rsp;
    int            steps [Clients];

    errors           = 0;
    cycle            = 0;
    done             = 1'b0;
    rst_n            = 1'b0;
    ready_percent    = 70;
    busy_percent     = 2;
    busy_left        = 0;
    busy_cycles      = 0;
    held_valid       = 1'b0;
    client_clear     = '0;
    assoc_start      = '0;
    step_accept      = 1'b0;
    step_next        = '0;
    step_start       = 1'b0;
    step             = '0;
    step_done        = 1'b0;
    step_rsp         = '0;
    load_start       = '0;
    load_beat_valid  = '0;
    batch_ack        = 1'b0;
    dist_valid       = 1'b0;
    residuals_seen   = 0;
    update_residuals = 0;
    batches_seen     = 0;
    engine_busy      = 1'b0;
    engine_last      = -1;
    client_switches  = 0;
    assoc_steps      = 0;
    proposals        = 0;
    slot_valid       = '0;
    foreach (engine_wants[c]) engine_wants[c] = 1'b0;
    foreach (det_reads[c]) det_reads[c] = 0;
    foreach (distances[l]) distances[l] = '0;
    foreach (gate_steps_of[s]) gate_steps_of[s] = 0;
    foreach (reads_of[s]) reads_of[s] = 0;
    foreach (rescans_of[s]) rescans_of[s] = 0;
    foreach (rescan_batches_of[s]) rescan_batches_of[s] = 0;
    foreach (track_npd[s]) track_npd[s] = 1'b0;
    foreach (track_below[s]) track_below[s] = 1'b0;
    for (int c = 0; c < Clients; c++) load_beat[c] = '0;

    scene_0();
    scene_1();
    for (int c = 0; c < Clients; c++) begin
      frame_ctx[c] = '0;
      frame_ctx[c].params.gamma = f32(gamma[c]);
      frame_ctx[c].params.r_min = f32(0.5);
      frame_ctx[c].params.r_max = f32(200.0);
      partition[c] = '{first: SlotWidth'(32 * c), last: SlotWidth'(32 * c + 31), base: '0,
                       limit: '0};
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // BOTH CLIENTS, STEPS INTERLEAVED
    fork
      begin
        load_list(0);
        predict(0);
        associate(0, steps[0]);
      end
      begin
        load_list(1);
        predict(1);
        associate(1, steps[1]);
      end
    join
    check(slot_npd[30] && !slot_live[30], "flagged track of client 0 is not live");
    check(slot_npd[42] && slot_below_rmin[43] && !slot_live[42] && !slot_live[43],
          "flagged tracks of client 1 are not live");
    check(client_switches >= 10, $sformatf("only %0d client switches", client_switches));

    for (int c = 0; c < Clients; c++) begin
      greedy(c);
      check_pairs(c);
    end
    check(expect_det_of_slot[3] == 1 && expect_det_of_slot[5] == 2, "reference of the greedy case");
    check(expect_det_of_slot[7] == 4 && expect_det_of_slot[9] == -1, "reference of the tie");
    check(expect_det_of_slot[33] == 0 && expect_det_of_slot[35] == 1
          && expect_det_of_slot[36] == 2 && expect_det_of_slot[41] == -1
          && expect_det_of_slot[44] == tail_first[1] + 1,
          "reference of client 1");
    check(gate_steps_of[21] >= 200 / 32, $sformatf("wall track ran %0d GATE steps", gate_steps_of[21]));
    check(gate_steps_of[40] >= 70 / 32, $sformatf("wall track of client 1 ran %0d GATE steps",
                                                  gate_steps_of[40]));
    check(reads_of[20] <= 2 + 32 + 2, $sformatf("track behind the wall read %0d entries", reads_of[20]));
    check(reads_of[10] <= 2 + 2, $sformatf("track at zero read %0d entries", reads_of[10]));
    check(busy_cycles > 0, "the track port was never held busy");
    $display("ASSOC steps %0d and %0d, client switches %0d, GATE steps of the wall tracks %0d and %0d, batches %0d, busy cycles %0d",
             steps[0], steps[1], client_switches, gate_steps_of[21], gate_steps_of[40],
             batches_seen, busy_cycles);

    // UPDATE of client 0 while client 1 is cleared
    fork
      run_step(0, StepUpdate, 3, 1'b0, 1'b0, 1'b1, 0, rsp);
      begin
        repeat (4) @(posedge clk);
        pulse_client_clear(1);
      end
    join
    check(rsp.det_index == 32'd1 && rsp.distance == f32(1.0),
          $sformatf("UPDATE gave index %0d distance %h", rsp.det_index, rsp.distance));
    check(update_residuals > 0 && update_z[0] == f32(det_range[0][1]), "UPDATE residual");
    check(det_stored[1] == '0 && !birth_next_valid[1], "no birth candidate of a cleared client");
    check(det_taken[1] == '0, "taken count of a cleared client");

    // BIRTH candidates of client 0, then of client 1 with its holds forgotten
    check_birth_candidates(0, 0);
    load_list(1);
    expect_det_matched[1].delete();
    check_birth_candidates(1, 32);

    // A new association of client 1 alone gives the same pairs
    for (int s = 32; s < 64; s++) begin
      for (int r = 0; r < 4; r++) track_mem[s * RowsPerSlot + r] = '0;
    end
    load_list(1);
    predict(1);
    associate(1, steps[1]);
    greedy(1);
    check_pairs(1);

    // LIST SCENES
    partition[0] = '{first: '0, last: SlotWidth'(Tracks - 1), base: '0, limit: '0};
    partition[1] = '{first: SlotWidth'(Tracks - 1), last: SlotWidth'(Tracks - 1), base: '0,
                     limit: '0};
    pulse_client_clear(1);
    for (int s = 32; s < 64; s++) begin
      slot_valid[s] = 1'b0;
      pair_dist.delete(s);
    end
    track_list[1].delete();
    scene_rescan();
    scene_ties();
    scene_list_size();
    scene_edges();
    scene_chain();
    scene_held_again();
    random_steps   = 0;
    random_rescans = 0;
    for (int i = 0; i < 24; i++) scene_random();
    $display("24 random scenes: %0d ASSOC steps, %0d rescans; %0d proposals in %0d ASSOC steps in all",
             random_steps, random_rescans, proposals, assoc_steps);
    scene_full();

    finish_test();
  end

endmodule
