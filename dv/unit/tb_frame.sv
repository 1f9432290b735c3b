// Unit testbench of the frame control with behavioural neighbours.
module tb_frame;
  import ovf_pkg::*;

  localparam ovf_cfg_t Cfg = '{
      Clients: 2,
      Tracks: 64,
      Detections: 256,
      Lanes: 8,
      DescQueueDepth: 4,
      ComplQueueDepth: 4,
      AxiAddrWidth: 40,
      AxiIdWidth: 4
  };

  localparam int unsigned TrackCount = Cfg.Tracks;
  localparam int unsigned ThisClient = 1;
  localparam int unsigned FirstSlot = 32;
  localparam int unsigned LastSlot = 47;
  localparam longint WindowBase = 64'h0001_0000;
  localparam longint WindowLimit = 64'h0003_ffff;
  localparam int unsigned MaxPending = 4;

  // Step cycles reported by the engine stand-in
  localparam int CyclesSetup = 20;
  localparam int CyclesPredict = 50;
  localparam int CyclesGate = 30;
  localparam int CyclesAssoc = 5;
  localparam int CyclesUpdate = 40;
  localparam int CyclesBirth = 25;

  localparam logic [31:0] NanWord = 32'h7fc0_0000;

  logic                                clk;
  logic                                rst_n;

  // DUT SIGNALS
  logic                                global_enable;
  ovf_partition_t                      partition;
  logic                                desc_valid;
  ovf_desc_entry_t                     desc_entry;
  logic                                desc_pop;
  logic                                compl_push;
  ovf_compl_t                          compl_entry;
  logic                                soft_reset;
  logic                                soft_reset_busy;
  logic                                client_clear;
  logic                                access_refused;
  logic                                refused_by_track;  // a refusal comes as a track fault
  logic                                track_fault_q;
  logic                                read_refused;
  logic                                frame_busy;
  logic                                has_work;
  logic                                rd_req_valid;
  ovf_rd_req_t                         rd_req;
  logic                                rd_req_ready;
  logic                                rd_beat_valid;
  ovf_rd_beat_t                        rd_beat;
  logic                                rd_outstanding;
  logic                                wr_outstanding;
  ovf_buffer_mask_t                    clear_buffers;
  f32_t                                load_r_min;
  f32_t                                load_r_max;
  logic                                load_start;
  ovf_buffer_t                         load_buffer;
  logic                                load_beat_valid;
  ovf_buffer_t                         load_beat_buffer;
  logic            [             63:0] load_beat;
  logic                                load_error;
  logic                                load_done;
  ovf_buffer_t                         run_buffer;
  logic            [DetCountWidth-1:0] det_stored;
  logic            [DetCountWidth-1:0] det_rejected;
  ovf_frame_ctx_t                      frame_ctx;
  ovf_meas_ctx_t                       meas_ctx;
  logic                                step_valid;
  ovf_step_req_t                       step_req;
  logic                                step_grant;
  logic                                step_done;
  ovf_step_rsp_t                       step_rsp;
  logic            [   TrackCount-1:0] slot_valid;
  logic            [   TrackCount-1:0] slot_live;
  logic            [   TrackCount-1:0] slot_matched;
  logic            [   TrackCount-1:0] slot_npd;
  logic            [   TrackCount-1:0] slot_below_rmin;
  logic                                assoc_start;
  logic                                birth_next_valid;
  logic            [     DetWidth-1:0] birth_next;
  logic            [DetCountWidth-1:0] det_taken;
  logic                                free_valid;
  logic            [    SlotWidth-1:0] free_slot;
  logic                                out_start;
  logic                                out_room;
  logic                                out_idle;
  logic                                out_error;
  logic            [             15:0] out_records;
  logic                                out_overflow;
  logic            [             15:0] npd_deleted;
  logic            [             15:0] below_rmin;
  logic            [             15:0] births;

  ovf_frame_ctl #(
    .Cfg        (Cfg),
    .ClientIndex(ThisClient)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .global_enable_i   (global_enable),
    .partition_i       (partition),
    .desc_valid_i      (desc_valid),
    .desc_entry_i      (desc_entry),
    .desc_pop_o        (desc_pop),
    .compl_push_o      (compl_push),
    .compl_entry_o     (compl_entry),
    .soft_reset_i      (soft_reset),
    .soft_reset_busy_o (soft_reset_busy),
    .client_clear_o    (client_clear),
    .write_refused_i   (access_refused && !refused_by_track),
    .track_fault_i     (track_fault_q),
    .read_refused_i    (read_refused),
    .frame_busy_o      (frame_busy),
    .has_work_o        (has_work),
    .rd_req_valid_o    (rd_req_valid),
    .rd_req_o          (rd_req),
    .rd_req_ready_i    (rd_req_ready),
    .rd_beat_valid_i   (rd_beat_valid),
    .rd_beat_i         (rd_beat),
    .rd_outstanding_i  (rd_outstanding),
    .wr_outstanding_i  (wr_outstanding),
    .clear_buffers_o   (clear_buffers),
    .load_r_min_o      (load_r_min),
    .load_r_max_o      (load_r_max),
    .load_start_o      (load_start),
    .load_buffer_o     (load_buffer),
    .load_beat_valid_o (load_beat_valid),
    .load_beat_buffer_o(load_beat_buffer),
    .load_beat_o       (load_beat),
    .load_error_o      (load_error),
    .load_done_i       (load_done),
    .run_buffer_o      (run_buffer),
    .det_stored_i      (det_stored),
    .det_rejected_i    (det_rejected),
    .frame_ctx_o       (frame_ctx),
    .meas_ctx_o        (meas_ctx),
    .step_valid_o      (step_valid),
    .step_req_o        (step_req),
    .step_grant_i      (step_grant),
    .step_done_i       (step_done),
    .step_rsp_i        (step_rsp),
    .slot_valid_i      (slot_valid),
    .slot_live_i       (slot_live),
    .slot_matched_i    (slot_matched),
    .slot_npd_i        (slot_npd),
    .slot_below_rmin_i (slot_below_rmin),
    .assoc_start_o     (assoc_start),
    .birth_next_valid_i(birth_next_valid),
    .birth_next_i      (birth_next),
    .det_taken_i       (det_taken),
    .free_valid_i      (free_valid),
    .free_slot_i       (free_slot),
    .out_start_o       (out_start),
    .out_room_i        (out_room),
    .out_idle_i        (out_idle),
    .out_error_i       (out_error),
    .out_records_i     (out_records),
    .out_overflow_i    (out_overflow),
    .npd_deleted_i     (npd_deleted),
    .below_rmin_i      (below_rmin),
    .births_i          (births)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // A refused track access reaches the frame control from the track
  // manager's flop a cycle later, a refused write from the guard's answer.
  // Both end in the same fault, and the refusals alternate between them.
  always @(posedge clk) begin
    if (!rst_n) begin
      refused_by_track <= 1'b0;
      track_fault_q    <= 1'b0;
    end else begin
      refused_by_track <= !refused_by_track;
      track_fault_q    <= access_refused && refused_by_track;
    end
  end

  int errors;
  int cycle = 0;

  always_ff @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // MEMORY AND READ PORT
  logic [63:0] mem           [longint];
  bit          error_beat    [longint];
  int          latency_low;
  int          latency_high;
  int          ready_percent;

  typedef struct {
    longint addr;
    int     beats;
    int     sent;
    int     due;
  } burst_t;

  burst_t bursts            [$];
  int     take_cycle        [$];
  longint take_addr         [$];
  int     take_beats        [$];
  bit     ready_hold;  // the port takes no request
  bit     last_held;   // the head burst's last beat waits
  bit     beat_now;    // the next beat goes out without a random gap
  int     beats_after_clear;
  longint refuse_addr;  // burst that the guard refuses, -1 for none
  int     refusals;
  int     refusal_cycle;

  function automatic void write32(longint addr, logic [31:0] value);
    longint word;
    logic [63:0] data;
    word = addr >> 3;
    data = mem.exists(word) ? mem[word] : 64'h0;
    if (addr[2]) data[63:32] = value;
    else data[31:0] = value;
    mem[word] = data;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready  <= 1'b0;
      rd_beat_valid <= 1'b0;
      rd_beat       <= '0;
      read_refused  <= 1'b0;
      refusals      <= 0;
    end else begin
      rd_req_ready <= ($urandom_range(99) < ready_percent) && (bursts.size() < MaxPending)
                      && !ready_hold;
      if (rd_req_valid && rd_req_ready && longint'(rd_req.addr) == refuse_addr) begin
        // Refused at the check: error beats in order, and the refusal pulse
        // well ahead of them
        for (int b = 0; b < int'(rd_req.beats); b++) begin
          error_beat[(refuse_addr >> 3) + longint'(b)] = 1'b1;
        end
        read_refused  <= 1'b1;
        refusals      <= refusals + 1;
        refusal_cycle <= cycle;
      end else begin
        read_refused <= 1'b0;
      end
      if (rd_req_valid && rd_req_ready) begin
        burst_t burst;
        burst.addr  = longint'(rd_req.addr);
        burst.beats = int'(rd_req.beats);
        burst.sent  = 0;
        burst.due   = cycle + latency_low + int'($urandom_range(latency_high - latency_low));
        bursts.push_back(burst);
        take_cycle.push_back(cycle);
        take_addr.push_back(burst.addr);
        take_beats.push_back(burst.beats);
        if (rd_req.beats == 0 || rd_req.beats > 16) fail("read request of a bad length");
        if ((burst.addr >> 12) != ((burst.addr + 8 * burst.beats - 1) >> 12)) begin
          fail("read request crosses a 4 KB page");
        end
      end
      rd_beat_valid <= 1'b0;
      if (bursts.size() > 0 && bursts[0].due <= cycle && (beat_now || $urandom_range(9) < 8)
          && !(last_held && bursts[0].sent == bursts[0].beats - 1)) begin
        longint word;
        word = (bursts[0].addr >> 3) + longint'(bursts[0].sent);
        rd_beat_valid <= 1'b1;
        rd_beat.data  <= mem.exists(word) ? mem[word] : 64'hdead_beef_dead_beef;
        rd_beat.error <= error_beat.exists(word);
        rd_beat.last  <= (bursts[0].sent == bursts[0].beats - 1);
        bursts[0].sent++;
        if (bursts[0].sent == bursts[0].beats) void'(bursts.pop_front());
      end
    end
  end

  assign rd_outstanding = (bursts.size() > 0) || rd_beat_valid || (rd_req_valid && rd_req_ready);

  // DESCRIPTOR AND COMPLETION QUEUES
  ovf_desc_entry_t desc_queue [$];
  ovf_compl_t      compl_log  [$];
  int              compl_cycle[$];
  bit              compl_loading[$];  // a list was in flight at the completion

  assign desc_valid = desc_queue.size() > 0;
  assign desc_entry = desc_valid ? desc_queue[0] : '0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (desc_pop) begin
        if (!desc_valid) fail("pop of an empty descriptor queue");
        else void'(desc_queue.pop_front());
      end
      if (compl_push) begin
        compl_log.push_back(compl_entry);
        compl_cycle.push_back(cycle);
        compl_loading.push_back(!u_dut.load_idle);
        // Reads of the next frame's descriptor or list may still be in flight
        if ((rd_outstanding && !u_dut.desc_busy
             && !(!u_dut.load_idle && u_dut.load_buffer != u_dut.run_buffer_q))
            || wr_outstanding || !out_idle) begin
          if (compl_entry.status inside {StatusBudget, StatusPartFault, StatusAborted}) begin
            fail("error completion while transfers are outstanding");
          end
        end
      end
    end
  end

  // DETECTION STORE
  // The real store, read back at each BIRTH grant to see that the running
  // frame finds its own list.
  f32_t     fences [FencesPerClient];
  f32_t     marks [MarksPerFence];
  logic     det_rd_en;
  logic [DetWidth-1:0] det_rd_addr;
  ovf_det_t det_rd_data;

  ovf_det_store #(
    .Cfg        (Cfg),
    .ReadLatency(2)
  ) u_store (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .clear_i           (clear_buffers),
    .r_min_i           (load_r_min),
    .r_max_i           (load_r_max),
    .load_start_i      (load_start),
    .load_buffer_i     (load_buffer),
    .load_beat_valid_i (load_beat_valid),
    .load_beat_buffer_i(load_beat_buffer),
    .load_beat_i       (load_beat),
    .load_error_i      (load_error),
    .load_done_o       (load_done),
    .rejected_o        (det_rejected),
    .run_buffer_i      (run_buffer),
    .stored_o          (det_stored),
    .fences_o          (fences),
    .mark_rd_en_i      (1'b0),
    .mark_block_i      ('0),
    .marks_o           (marks),
    .rd_en_i           (det_rd_en),
    .rd_addr_i         (det_rd_addr),
    .rd_data_o         (det_rd_data)
  );

  int   beats_loaded;
  int   buffer_writes [DetBuffers];
  logic window_open = 1'b0;
  int   window_rd_beats;
  int   window_load_beats;
  int   window_writes;

  always_ff @(posedge clk) begin
    if (window_open && rd_beat_valid) window_rd_beats <= window_rd_beats + 1;
    if (window_open && load_beat_valid) window_load_beats <= window_load_beats + 1;
    if (window_open && u_store.write_q) window_writes <= window_writes + 1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_loaded <= 0;
      for (int b = 0; b < DetBuffers; b++) buffer_writes[b] <= 0;
    end else begin
      if (load_start) beats_loaded <= 0;
      else if (load_beat_valid) beats_loaded <= beats_loaded + 1;
      if (u_store.write_q) begin
        buffer_writes[u_store.write_buffer_q] <= buffer_writes[u_store.write_buffer_q] + 1;
      end
    end
  end

  // ENGINE, GATE AND TRACK STAND-INS
  // Per slot: flags of PREDICT, GATE steps of the window scan and of each
  // rescan, and the squared distance of every passing pair (-1 where the
  // pair fails the gate). Pairs use buffer addresses.
  logic npd_cfg   [TrackCount];
  logic below_cfg [TrackCount];
  int   gate_steps_cfg [TrackCount];
  int   rescan_steps_cfg [TrackCount];
  int   pair_dist [TrackCount][MaxDetections];
  int   list_cap;     // entries a candidate list holds before it is truncated
  int   assoc_limit;  // proposals of one ASSOC step
  int   step_delay;
  logic grant_at_once;  // grant in the cycle after the request, as an idle engine does
  logic grant_hold;     // another client holds the engine
  int   grant_draw;
  logic grant_offer;    // the engine takes the request in this cycle
  int   lapsed_offers;  // offers that met a withdrawn request
  int   drain_cycles;

  typedef struct {
    ovf_step_e kind;
    int        slot;
    int        det;
    logic      first;
    logic      rescan;
    logic      matched;
  } step_log_t;

  step_log_t     step_log        [            $];
  int            step_start_cycle[            $];
  logic          engine_busy;
  int            engine_left;
  ovf_step_req_t engine_step;
  int            gate_count;
  int            pending_records;  // queued, not started
  logic          writer_busy;  // one record on the bus
  int            writer_gap;
  int            drain_timer;
  int            room_limit;  // records buffered, 0 for no limit
  int            write_start_cycle[$];
  int            clear_cycle     [$];
  int            client_clears;
  int            out_starts;
  int            step_done_cycle [            $];
  int            step_ask_cycle  [            $];
  logic          step_valid_q;

  // Matching state of the gate stand-in, reset by assoc_start
  int   pair_order   [TrackCount][MaxDetections];  // detections by (distance, address)
  int   pair_count   [TrackCount];
  int   offered      [TrackCount];  // entries of the order offered so far
  int   loaded       [TrackCount];  // entries brought in by the scan and its rescans
  logic gated        [TrackCount];
  int   held_det     [TrackCount];
  int   holder       [MaxDetections];
  logic born_seen    [MaxDetections];
  logic born_mark_q  [2];
  int   born_det_q   [2];
  int   resume_slot;
  logic rescan_wait;  // an ASSOC response named a slot for its rescan
  int   rescan_wait_slot;
  logic rescan_open;  // the named slot's rescan has started
  logic assoc_open;   // no ASSOC response with no free track yet
  logic assoc_seen;   // the frame has run an ASSOC step
  int   assoc_proposals;

  function automatic int step_cycles(ovf_step_e kind);
    case (kind)
      StepSetup:   return CyclesSetup;
      StepPredict: return CyclesPredict;
      StepGate:    return CyclesGate;
      StepAssoc:   return CyclesAssoc;
      StepUpdate:  return CyclesUpdate;
      default:     return CyclesBirth;
    endcase
  endfunction

  // Candidate list of a slot after its window scan, in the order its
  // offers are made
  function automatic void build_list(int s);
    int count;
    count = 0;
    for (int d = 0; d < int'(det_stored); d++) begin
      if (pair_dist[s][d] >= 0) begin
        int k;
        k = count;
        while (k > 0 && pair_dist[s][pair_order[s][k-1]] > pair_dist[s][d]) begin
          pair_order[s][k] = pair_order[s][k-1];
          k--;
        end
        pair_order[s][k] = d;
        count++;
      end
    end
    pair_count[s] = count;
    offered[s]    = 0;
    loaded[s]     = (count < list_cap) ? count : list_cap;
    held_det[s]   = -1;
    gated[s]      = 1'b1;
  endfunction

  function automatic logic track_free(int s);
    return gated[s] && held_det[s] < 0 && offered[s] < pair_count[s];
  endfunction

  // A detection keeps the smaller of (distance, slot)
  function automatic logic wins(int s, int h, int d);
    return pair_dist[s][d] < pair_dist[h][d] || (pair_dist[s][d] == pair_dist[h][d] && s < h);
  endfunction

  // One ASSOC step: offers from free tracks until none is left, the step is
  // full, or a truncated list runs out and needs its rescan
  function automatic ovf_step_rsp_t assoc_step();
    ovf_step_rsp_t rsp;
    int            proposals;
    rsp       = '0;
    proposals = 0;
    while (proposals < assoc_limit) begin
      int s;
      int d;
      s = -1;
      if (resume_slot >= 0 && track_free(resume_slot)) begin
        s = resume_slot;
      end else begin
        for (int t = LastSlot; t >= FirstSlot; t--) if (track_free(t)) s = t;
      end
      resume_slot = -1;
      if (s < 0) break;
      if (offered[s] == loaded[s]) begin
        rsp.rescan       = 1'b1;
        rsp.rescan_slot  = SlotWidth'(s);
        rescan_wait      = 1'b1;
        rescan_wait_slot = s;
        rescan_open      = 1'b0;
        resume_slot      = s;
        break;
      end
      d = pair_order[s][offered[s]];
      offered[s]++;
      proposals++;
      if (holder[d] < 0) begin
        holder[d]   = s;
        held_det[s] = d;
      end else if (wins(s, holder[d], d)) begin
        held_det[holder[d]] = -1;
        resume_slot         = holder[d];
        holder[d]           = s;
        held_det[s]         = d;
      end else begin
        resume_slot = s;
      end
    end
    for (int t = FirstSlot; t <= LastSlot; t++) if (track_free(t)) rsp.assoc_more = 1'b1;
    rsp.proposals = ProposalWidth'(proposals);
    assoc_proposals += proposals;
    return rsp;
  endfunction

  function automatic void clear_matching();
    for (int s = 0; s < TrackCount; s++) begin
      gated[s]    = 1'b0;
      held_det[s] = -1;
      pair_count[s] = 0;
      offered[s]  = 0;
      loaded[s]   = 0;
    end
    for (int d = 0; d < MaxDetections; d++) begin
      holder[d]    = -1;
      born_seen[d] = 1'b0;
    end
    resume_slot = -1;
    rescan_wait = 1'b0;
    rescan_open = 1'b0;
    assoc_open  = 1'b1;
    assoc_seen  = 1'b0;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_offer     <= 1'b0;
      step_done       <= 1'b0;
      step_rsp        <= '0;
      engine_busy     <= 1'b0;
      engine_left     <= 0;
      slot_valid      <= '0;
      slot_live       <= '0;
      slot_matched    <= '0;
      slot_npd        <= '0;
      slot_below_rmin <= '0;
      gate_count      <= 0;
      pending_records <= 0;
      writer_busy     <= 1'b0;
      writer_gap      <= 0;
      drain_timer     <= 0;
      out_records     <= '0;
      npd_deleted     <= '0;
      below_rmin      <= '0;
      births          <= '0;
      client_clears   <= 0;
      out_starts      <= 0;
      born_mark_q[0]  <= 1'b0;
      born_mark_q[1]  <= 1'b0;
      clear_matching();
      assoc_open      = 1'b0;
    end else begin
      grant_offer <= 1'b0;
      step_done   <= 1'b0;

      // Grant with a random delay, one step at a time. The grant is the offer
      // of the cycle and the request of the same cycle, so an offer that meets
      // a request withdrawn at an early end lapses and the engine stays idle.
      grant_draw = $urandom_range(3);
      if (grant_offer && !step_valid) begin
        engine_busy <= 1'b0;
        void'(step_log.pop_back());
        void'(step_start_cycle.pop_back());
        lapsed_offers++;
      end else if (step_valid && !grant_offer && !engine_busy && !grant_hold
                   && (grant_at_once || grant_draw == 0)) begin
        step_log_t entry;
        grant_offer <= 1'b1;
        engine_busy <= 1'b1;
        engine_left <= step_delay;
        engine_step <= step_req;
        entry.kind    = step_req.kind;
        entry.slot    = int'(step_req.slot);
        entry.det     = int'(step_req.det);
        entry.first   = step_req.first;
        entry.rescan  = step_req.rescan;
        entry.matched = step_req.matched;
        step_log.push_back(entry);
        step_start_cycle.push_back(cycle);
        if (step_req.client != ClientWidth'(ThisClient)) fail("step of another client");
        case (step_req.kind)
          StepGate: begin
            if (!step_req.rescan && assoc_seen) fail("window scan GATE step after an ASSOC step");
            if (step_req.rescan && !rescan_wait) fail("rescan GATE step that no ASSOC step asked for");
            if (step_req.rescan && rescan_wait && int'(step_req.slot) != rescan_wait_slot) begin
              fail($sformatf("rescan GATE step of slot %0d, the ASSOC response named %0d",
                             step_req.slot, rescan_wait_slot));
            end
            if (step_req.rescan && rescan_wait && step_req.first == rescan_open) begin
              fail("rescan GATE step with the wrong first bit");
            end
            if (step_req.rescan) rescan_open = 1'b1;
          end
          StepAssoc: begin
            if (rescan_wait) fail("ASSOC step before the rescan it asked for");
            if (!assoc_open) fail("ASSOC step after the gate unit reported no free track");
            if (step_req.first || step_req.rescan) fail("ASSOC step with GATE flags");
            assoc_seen = 1'b1;
          end
          StepUpdate: begin
            if (assoc_open || rescan_wait) fail("UPDATE step before the ASSOC steps ended");
          end
          default: ;
        endcase
      end else if (engine_busy && !grant_offer) begin
        if (engine_left > 0) begin
          engine_left <= engine_left - 1;
        end else begin
          int s;
          engine_busy     <= 1'b0;
          step_done       <= 1'b1;
          step_done_cycle.push_back(cycle + 1);
          step_rsp        <= '0;
          step_rsp.cycles <= StepCycleWidth'(step_cycles(engine_step.kind));
          s = int'(engine_step.slot);
          case (engine_step.kind)
            StepPredict: begin
              step_rsp.npd        <= npd_cfg[s];
              step_rsp.below_rmin <= below_cfg[s];
              slot_npd[s]         <= npd_cfg[s];
              slot_below_rmin[s]  <= below_cfg[s];
              slot_live[s]        <= !npd_cfg[s] && !below_cfg[s];
            end
            StepGate: begin
              int steps;
              steps = engine_step.rescan ? rescan_steps_cfg[s] : gate_steps_cfg[s];
              if (engine_step.first) gate_count <= 1;
              else gate_count <= gate_count + 1;
              if ((engine_step.first ? 1 : gate_count + 1) < steps) begin
                step_rsp.gate_more <= 1'b1;
              end else if (engine_step.rescan) begin
                loaded[s]   = (loaded[s] + list_cap < pair_count[s]) ? loaded[s] + list_cap
                                                                     : pair_count[s];
                rescan_wait = 1'b0;
                rescan_open = 1'b0;
              end else begin
                build_list(s);
              end
            end
            StepAssoc: begin
              ovf_step_rsp_t rsp;
              rsp = assoc_step();
              rsp.cycles = StepCycleWidth'(CyclesAssoc);
              step_rsp <= rsp;
              assoc_open = rsp.assoc_more;
              for (int t = FirstSlot; t <= LastSlot; t++) slot_matched[t] <= held_det[t] >= 0;
            end
            StepUpdate: begin
              if (engine_step.npd) begin
                slot_valid[s] <= 1'b0;
                npd_deleted   <= npd_deleted + 1'b1;
              end else begin
                if (engine_step.below_rmin) below_rmin <= below_rmin + 1'b1;
                pending_records <= pending_records + 1;
                out_records     <= out_records + 1'b1;
              end
            end
            StepBirth: begin
              slot_valid[s]   <= 1'b1;
              births          <= births + 1'b1;
              pending_records <= pending_records + 1;
              out_records     <= out_records + 1'b1;
            end
            default: ;
          endcase
        end
      end

      // A born detection is marked at its grant and leaves the birth
      // candidate two cycles later
      born_mark_q[0] <= step_grant && engine_step.kind == StepBirth;
      born_det_q[0]  <= int'(engine_step.det);
      born_mark_q[1] <= born_mark_q[0];
      born_det_q[1]  <= born_det_q[0];
      if (born_mark_q[1]) born_seen[born_det_q[1]] = 1'b1;

      // Association starts with no holders
      if (assoc_start) begin
        slot_matched <= '0;
        clear_matching();
      end

      // Output writer: one record on the bus at a time, a short gap between
      // records, queued records dropped by a clear
      writer_gap <= (writer_gap > 0) ? writer_gap - 1 : 0;
      if (writer_busy) begin
        if (drain_timer >= drain_cycles) begin
          writer_busy <= 1'b0;
          writer_gap  <= 2;
        end else begin
          drain_timer <= drain_timer + 1;
        end
      end else if (pending_records > 0 && writer_gap == 0 && !client_clear
                   && !(step_done && engine_step.kind inside {StepUpdate, StepBirth})) begin
        writer_busy     <= 1'b1;
        drain_timer     <= 0;
        pending_records <= pending_records - 1;
        write_start_cycle.push_back(cycle);
      end
      if (out_start) begin
        out_records <= '0;
        npd_deleted <= '0;
        below_rmin  <= '0;
        births      <= '0;
        out_starts  <= out_starts + 1;
        if (!out_idle) fail("output counters restarted with records pending");
      end
      if (client_clear) begin
        client_clears   <= client_clears + 1;
        pending_records <= 0;
        clear_cycle.push_back(cycle);
        for (int s = FirstSlot; s <= LastSlot; s++) begin
          slot_valid[s] <= 1'b0;
          slot_live[s]  <= 1'b0;
        end
      end
    end
  end

  assign step_grant = grant_offer && step_valid;

  // First cycle of every step request
  always_ff @(posedge clk) begin
    step_valid_q <= rst_n && step_valid && !step_grant;
    if (rst_n && step_valid && !step_valid_q) step_ask_cycle.push_back(cycle);
  end

  assign out_idle       = (pending_records == 0) && !writer_busy;
  assign wr_outstanding = writer_busy;
  assign out_room       = (room_limit == 0) || (pending_records + int'(writer_busy) < room_limit);
  assign out_error      = 1'b0;
  assign out_overflow   = 1'b0;

  // Lowest free slot, and lowest stored detection neither held nor born
  always_comb begin
    free_valid = 1'b0;
    free_slot  = '0;
    for (int s = LastSlot; s >= FirstSlot; s--) begin
      if (!slot_valid[s]) begin
        free_valid = 1'b1;
        free_slot  = SlotWidth'(s);
      end
    end
    birth_next_valid = 1'b0;
    birth_next       = '0;
    det_taken        = '0;
    for (int d = MaxDetections - 1; d >= 0; d--) begin
      if (d < int'(det_stored)) begin
        if (holder[d] >= 0 || born_seen[d]) begin
          det_taken = det_taken + 1'b1;
        end else begin
          birth_next_valid = 1'b1;
          birth_next       = DetWidth'(d);
        end
      end
    end
  end

  // LOAD, PROMOTION AND CLEAR MONITORS
  int               load_start_cycle [$];
  ovf_buffer_t      load_start_buffer[$];
  int               promote_cycle    [$];
  bit               promote_loaded   [$];  // the list was in before the frame ran
  ovf_buffer_mask_t clear_mask       [$];
  bit               clear_loading    [$];  // a list was in flight at the clear
  int               load_error_cycle [$];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (load_start) begin
        load_start_cycle.push_back(cycle);
        load_start_buffer.push_back(load_buffer);
      end
      if (u_dut.promote) begin
        promote_cycle.push_back(cycle);
        promote_loaded.push_back(u_dut.load_done[u_dut.next_buffer]);
      end
      if (client_clear) begin
        clear_mask.push_back(clear_buffers);
        clear_loading.push_back(!u_dut.load_idle);
      end
      if (load_error) load_error_cycle.push_back(cycle);
    end
  end

  // BIRTH READ BACK
  logic read_check_q [2];
  int   read_marker_q [2];
  int   birth_reads;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_rd_en        <= 1'b0;
      det_rd_addr      <= '0;
      read_check_q[0]  <= 1'b0;
      read_check_q[1]  <= 1'b0;
      birth_reads      <= 0;
    end else begin
      det_rd_en        <= step_grant && engine_step.kind == StepBirth;
      det_rd_addr      <= engine_step.det;
      read_marker_q[0] <= list_marker(longint'(frame_ctx.desc.det_addr));
      read_check_q[0]  <= det_rd_en;
      read_marker_q[1] <= read_marker_q[0];
      read_check_q[1]  <= read_check_q[0];
      if (read_check_q[1]) begin
        birth_reads <= birth_reads + 1;
        if (det_rd_data.doppler != integer_bits(read_marker_q[1])
            || det_rd_data.range != integer_bits(2 + int'(det_rd_data.index))) begin
          fail($sformatf("BIRTH read back: detection %0d range %h Doppler %h, running list %0d",
                         det_rd_data.index, det_rd_data.range, det_rd_data.doppler,
                         read_marker_q[1]));
        end
      end
    end
  end

  // SCENARIO HELPERS
  localparam logic [31:0] One = 32'h3f80_0000;
  localparam logic [31:0] Half = 32'h3f00_0000;

  function automatic ovf_params_t default_params();
    ovf_params_t p;
    p.var_range   = 32'h3c23_d70a;
    p.var_azimuth = 32'h38d1_b717;
    p.var_doppler = 32'h3c23_d70a;
    p.q           = One;
    p.gamma       = 32'h4180_0000;
    p.p0_pos      = One;
    p.p0_vel      = 32'h41c8_0000;
    p.p0_acc      = 32'h4080_0000;
    p.r_min       = One;
    p.r_max       = 32'h4348_0000;
    p.m           = 4'd2;
    p.n           = 4'd3;
    p.k           = 4'd3;
    return p;
  endfunction

  // Descriptor words, edited per test before write_desc
  logic [31:0] words[16];

  function automatic void base_desc(int tag, longint det_addr, int count, longint out_addr,
                                    int capacity, int budget);
    words[DescWordMagic]    = DescMagic;
    words[DescWordTag]      = 32'(tag);
    words[DescWordDetLo]    = det_addr[31:0];
    words[DescWordDetHi]    = det_addr[63:32];
    words[DescWordDetCount] = 32'(count);
    words[DescWordOutCap]   = 32'(capacity);
    words[DescWordOutLo]    = out_addr[31:0];
    words[DescWordOutHi]    = out_addr[63:32];
    words[DescWordDt]       = Half;
    words[DescWordCos]      = One;
    words[DescWordSin]      = 32'h0;
    words[DescWordTx]       = 32'hbf80_0000;
    words[DescWordTy]       = 32'h0;
    words[DescWordEx]       = 32'h4120_0000;
    words[DescWordEy]       = 32'h0;
    words[DescWordBudget]   = 32'(budget);
  endfunction

  function automatic void write_desc(longint addr);
    for (int w = 0; w < 16; w++) write32(addr + 4 * w, words[w]);
  endfunction

  // Binary32 of a small positive integer
  function automatic logic [31:0] integer_bits(int value);
    int exponent;
    exponent = 0;
    while ((value >> (exponent + 1)) != 0) exponent++;
    return {1'b0, 8'(exponent + 127), 23'((value << (23 - exponent)) & 32'h007f_ffff)};
  endfunction

  // Every list carries its own radial velocity, so a read back shows whose
  // list a buffer holds
  function automatic int list_marker(longint addr);
    return int'((addr >> 12) & 255);
  endfunction

  // Detection list with increasing ranges; listed indices get a NaN range
  function automatic void write_dets(longint addr, int count, int nan_index);
    for (int d = 0; d < count; d++) begin
      write32(addr + 16 * d, (d == nan_index) ? NanWord : integer_bits(2 + d));
      write32(addr + 16 * d + 4, 32'h3dcc_cccd);  // 0.1
      write32(addr + 16 * d + 8, integer_bits(list_marker(addr)));
      write32(addr + 16 * d + 12, 32'h0);
    end
  endfunction

  task automatic push_desc(longint addr, ovf_params_t params);
    ovf_desc_entry_t entry;
    entry.addr   = AddrWidth'(addr);
    entry.params = params;
    desc_queue.push_back(entry);
  endtask

  task automatic wait_completions(int count, int limit, string name);
    int start;
    start = cycle;
    while (compl_log.size() < count) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: watchdog, %0d of %0d completions after %0d cycles",
             name,
             compl_log.size(),
             count,
             limit
             ));
        return;
      end
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic expect_compl(string name, int index, int tag, ovf_status_e status);
    if (index >= compl_log.size()) begin
      fail($sformatf("%s: completion %0d missing", name, index));
    end else if (compl_log[index].tag != 32'(tag) || compl_log[index].status != status) begin
      fail($sformatf(
           "%s: completion %0d tag %0d status %0d, expected tag %0d status %0d",
           name,
           index,
           compl_log[index].tag,
           compl_log[index].status,
           tag,
           status
           ));
    end
  endtask

  task automatic reset_bench();
    rst_n           = 1'b0;
    global_enable   = 1'b1;
    soft_reset      = 1'b0;
    access_refused  = 1'b0;
    refuse_addr     = -1;
    latency_low     = 4;
    latency_high    = 12;
    ready_percent   = 70;
    ready_hold      = 1'b0;
    last_held       = 1'b0;
    beat_now        = 1'b0;
    step_delay      = 3;
    grant_at_once   = 1'b0;
    grant_hold      = 1'b0;
    lapsed_offers   = 0;
    drain_cycles    = 8;
    room_limit      = 0;
    partition.first = SlotWidth'(FirstSlot);
    partition.last  = SlotWidth'(LastSlot);
    partition.base  = AddrWidth'(WindowBase);
    partition.limit = AddrWidth'(WindowLimit);
    for (int s = 0; s < TrackCount; s++) begin
      npd_cfg[s]        = 1'b0;
      below_cfg[s]      = 1'b0;
      gate_steps_cfg[s]   = 1;
      rescan_steps_cfg[s] = 1;
      for (int d = 0; d < MaxDetections; d++) pair_dist[s][d] = -1;
    end
    list_cap        = 32;
    assoc_limit     = 64;
    assoc_proposals = 0;
    desc_queue.delete();
    compl_log.delete();
    compl_cycle.delete();
    compl_loading.delete();
    step_log.delete();
    step_start_cycle.delete();
    step_done_cycle.delete();
    step_ask_cycle.delete();
    write_start_cycle.delete();
    clear_cycle.delete();
    load_start_cycle.delete();
    load_start_buffer.delete();
    promote_cycle.delete();
    promote_loaded.delete();
    clear_mask.delete();
    clear_loading.delete();
    load_error_cycle.delete();
    bursts.delete();
    take_cycle.delete();
    take_addr.delete();
    take_beats.delete();
    error_beat.delete();
    mem.delete();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
  endtask

  // Tracks present before a frame: valid slots written by the bench
  task automatic preset_tracks(int slots[$]);
    @(negedge clk);
    foreach (slots[i]) slot_valid[slots[i]] = 1'b1;
  endtask

  function automatic string step_name(step_log_t entry);
    string name;
    name =
        $sformatf("%s %0d", entry.kind.name(), (entry.kind == StepBirth) ? entry.det : entry.slot);
    if (entry.kind == StepGate && !entry.first) name = {name, "+"};
    if (entry.kind == StepGate && entry.rescan) name = {name, " rescan"};
    return name;
  endfunction

  task automatic check_steps(string name, string expected[$], int from);
    for (int i = 0; i < expected.size(); i++) begin
      string got;
      got = (from + i < step_log.size()) ? step_name(step_log[from+i]) : "none";
      if (got != expected[i]) begin
        fail($sformatf("%s: step %0d is %s, expected %s", name, i, got, expected[i]));
        return;
      end
    end
    $display("%s: %0d steps in the expected order", name, expected.size());
  endtask

  // TESTS

  // One frame through every pass. Slots 33, 36 and 40 hold tracks. Slot 33
  // needs two GATE steps and takes detection 1, slot 36 takes detection 3,
  // slot 40 has no passing pair, and one ASSOC step settles both. Detection 2 of six is rejected, so the
  // stored ones are 0 1 3 4 5 at buffer addresses 0 to 4 and the buffer
  // addresses 0, 2 and 4 are born into the lowest free slots 32, 34, 35.
  task automatic test_normal_frame();
    string expected[$];
    reset_bench();
    preset_tracks('{33, 36, 40});
    gate_steps_cfg[33] = 2;
    pair_dist[33][1] = 2;
    pair_dist[36][3] = 1;
    base_desc(11, 64'h0001_2000, 6, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0040);
    write_dets(64'h0001_2000, 6, 2);
    push_desc(64'h0001_0040, default_params());
    wait_completions(1, 5_000, "normal frame");
    expected = '{
        "StepSetup 0",
        "StepPredict 33",
        "StepPredict 36",
        "StepPredict 40",
        "StepGate 33",
        "StepGate 33+",
        "StepGate 36",
        "StepGate 40",
        "StepAssoc 32",
        "StepUpdate 33",
        "StepUpdate 36",
        "StepUpdate 40",
        "StepBirth 0",
        "StepBirth 2",
        "StepBirth 4"
    };
    check_steps("normal frame", expected, 0);
    if (step_log.size() != expected.size()) begin
      fail($sformatf("normal frame: %0d steps, expected %0d", step_log.size(), expected.size()));
    end
    expect_compl("normal frame", 0, 11, StatusOk);
    if (compl_log.size() > 0) begin
      ovf_compl_t c;
      int charge;
      c = compl_log[0];
      charge = CyclesSetup + 3 * CyclesPredict + 4 * CyclesGate + CyclesAssoc
             + 3 * CyclesUpdate + 3 * CyclesBirth;
      if (c.rejected != 16'd1 || c.records != 16'd6 || c.births != 16'd3
          || c.births_dropped != 16'd0 || c.charge != 32'(charge) || c.det_read_error) begin
        fail($sformatf(
             "normal frame: rejected %0d records %0d births %0d dropped %0d charge %0d (expected 1 6 3 0 %0d)",
             c.rejected,
             c.records,
             c.births,
             c.births_dropped,
             c.charge,
             charge
             ));
      end
      if (step_log[9].matched != 1'b1 || step_log[10].matched != 1'b1
          || step_log[11].matched != 1'b0) begin
        fail("normal frame: UPDATE steps carry the wrong match bits");
      end
    end
  endtask

  // A contested detection over several ASSOC steps of one proposal each.
  // Slot 33 holds detection 1 until slot 40, nearer, takes it, then moves on
  // to detection 3. The third response reports no free track, so no fourth
  // ASSOC step runs.
  task automatic test_contested();
    string expected[$];
    reset_bench();
    preset_tracks('{33, 40});
    pair_dist[33][1] = 4;
    pair_dist[33][3] = 6;
    pair_dist[40][1] = 2;
    assoc_limit      = 1;
    base_desc(15, 64'h0001_2000, 4, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 4, -1);
    push_desc(64'h0001_0000, default_params());
    wait_completions(1, 5_000, "contested");
    expected = '{
        "StepSetup 0",
        "StepPredict 33",
        "StepPredict 40",
        "StepGate 33",
        "StepGate 40",
        "StepAssoc 32",
        "StepAssoc 32",
        "StepAssoc 32",
        "StepUpdate 33",
        "StepUpdate 40",
        "StepBirth 0",
        "StepBirth 2"
    };
    check_steps("contested", expected, 0);
    if (step_log.size() != expected.size()) begin
      fail($sformatf("contested: %0d steps, expected %0d", step_log.size(), expected.size()));
    end else if (!step_log[8].matched || !step_log[9].matched) begin
      fail("contested: UPDATE steps without their match");
    end
    if (held_det[33] != 3 || held_det[40] != 1 || assoc_proposals != 3) begin
      fail($sformatf("contested: slots 33 and 40 hold %0d and %0d after %0d proposals", held_det[33],
                     held_det[40], assoc_proposals));
    end
    expect_compl("contested", 0, 15, StatusOk);
    if (compl_log.size() > 0 && (compl_log[0].records != 16'd4 || compl_log[0].births != 16'd2)) begin
      fail($sformatf(
           "contested: records %0d births %0d, expected 4 2",
           compl_log[0].records,
           compl_log[0].births
           ));
    end
  endtask

  // Candidate lists cut to one entry run out in ASSOC steps.
  // Slot 34 loses detection 0 to slot 35 and asks for its rescan, which takes
  // two GATE steps, then loses detection 1 to slot 36 and has no pair left.
  // Slot 38 loses detection 1 too and asks for its own rescan, which finds
  // detection 2. Detections 3 and 4 are born.
  task automatic test_assoc_rescan();
    string expected[$];
    reset_bench();
    preset_tracks('{34, 35, 36, 38});
    list_cap              = 1;
    rescan_steps_cfg[34]  = 2;
    pair_dist[34][0]      = 4;
    pair_dist[34][1]      = 6;
    pair_dist[35][0]      = 1;
    pair_dist[36][1]      = 1;
    pair_dist[38][1]      = 2;
    pair_dist[38][2]      = 3;
    grant_at_once         = 1'b1;
    step_delay            = 20;
    base_desc(17, 64'h0001_2000, 5, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 5, -1);
    push_desc(64'h0001_0000, default_params());
    wait_completions(1, 5_000, "ASSOC rescan");
    expected = '{
        "StepSetup 0",
        "StepPredict 34",
        "StepPredict 35",
        "StepPredict 36",
        "StepPredict 38",
        "StepGate 34",
        "StepGate 35",
        "StepGate 36",
        "StepGate 38",
        "StepAssoc 32",
        "StepGate 34 rescan",
        "StepGate 34+ rescan",
        "StepAssoc 32",
        "StepGate 38 rescan",
        "StepAssoc 32",
        "StepUpdate 34",
        "StepUpdate 35",
        "StepUpdate 36",
        "StepUpdate 38",
        "StepBirth 3",
        "StepBirth 4"
    };
    check_steps("ASSOC rescan", expected, 0);
    if (step_log.size() != expected.size()) begin
      fail($sformatf("ASSOC rescan: %0d steps, expected %0d", step_log.size(), expected.size()));
    end else begin
      if (step_log[15].matched || !step_log[16].matched || !step_log[17].matched
          || !step_log[18].matched) begin
        fail("ASSOC rescan: UPDATE steps carry the wrong match bits");
      end
      check_gaps("ASSOC rescan", expected.size());
    end
    if (held_det[34] != -1 || held_det[35] != 0 || held_det[36] != 1 || held_det[38] != 2) begin
      fail($sformatf("ASSOC rescan: slots 34 35 36 38 hold %0d %0d %0d %0d, expected -1 0 1 2",
                     held_det[34], held_det[35], held_det[36], held_det[38]));
    end
    expect_compl("ASSOC rescan", 0, 17, StatusOk);
    if (compl_log.size() > 0) begin
      int charge;
      charge = CyclesSetup + 4 * CyclesPredict + 7 * CyclesGate + 3 * CyclesAssoc
             + 4 * CyclesUpdate + 2 * CyclesBirth;
      if (compl_log[0].records != 16'd6 || compl_log[0].births != 16'd2
          || compl_log[0].births_dropped != 16'd0 || compl_log[0].charge != 32'(charge)) begin
        fail($sformatf("ASSOC rescan: records %0d births %0d dropped %0d charge %0d, expected 6 2 0 %0d",
                       compl_log[0].records, compl_log[0].births, compl_log[0].births_dropped,
                       compl_log[0].charge, charge));
      end
    end
  endtask

  // Every descriptor and parameter check, each followed in the same queue by
  // the next, and a good frame at the end.
  task automatic test_desc_checks();
    ovf_params_t params;
    longint      addr;
    int          tag;
    ovf_status_e expected[$];
    int          tags    [$];
    reset_bench();
    addr = 64'h0001_0000;
    tag  = 100;

    // Helper pattern: start from a good descriptor, break one thing
    for (int test_case = 0; test_case < 26; test_case++) begin
      ovf_status_e status;
      longint      push_addr;
      int          expected_tag;
      params = default_params();
      base_desc(tag, 64'h0001_2000, 4, 64'h0001_8000, 8, 0);
      write_dets(64'h0001_2000, 4, -1);
      status       = StatusDescError;
      push_addr    = addr;
      expected_tag = tag;
      case (test_case)
        0:  words[DescWordMagic] = 32'h4f56_0002;
        1:  words[DescWordDetCount] = 32'd257;
        2:  words[DescWordOutCap] = 32'd65;
        3:  words[DescWordDetLo] = 32'h0001_2008;
        4:  words[DescWordDetLo] = 32'h0003_fff0;  // last detection past the limit
        5:  words[DescWordOutLo] = 32'h0001_8040;  // misaligned output
        6:  words[DescWordOutLo] = 32'h0003_fc80;  // last record past the limit
        7:  words[DescWordDt] = NanWord;
        8:  words[DescWordDt] = 32'hbf80_0000;  // negative
        9:  words[DescWordCos] = 32'h7f80_0000;  // infinite
        10: words[DescWordEy] = NanWord;
        11: begin
          params.q = 32'hbf80_0000;
          status   = StatusParamError;
        end
        12: begin
          params.r_min = 32'h4348_0001;
          status = StatusParamError;
        end
        13: begin
          params.m = 4'd0;
          status   = StatusParamError;
        end
        14: begin
          params.m = 4'd4;
          params.n = 4'd3;
          status   = StatusParamError;
        end
        15: begin
          params.n = 4'd9;
          params.m = 4'd2;
          status   = StatusParamError;
        end
        16: begin
          params.k = 4'd0;
          status   = StatusParamError;
        end
        17: begin
          params.gamma = 32'h7f80_0000;
          status = StatusParamError;
        end
        18: begin
          push_addr = addr + 32;
          expected_tag = 0;
        end  // misaligned descriptor
        19: begin
          push_addr = 64'h0000_ffc0;
          expected_tag = 0;
        end  // below the window
        20: begin
          expected_tag = 0;
          error_beat[(addr>>3)+3] = 1'b1;
        end  // SLVERR
        21: begin
          // Zero capacity: the output address is not checked
          words[DescWordOutCap] = 32'd0;
          words[DescWordOutLo] = 32'h0100_0000;
          status = StatusOk;
        end
        22: begin
          // Both bad: the descriptor error wins
          words[DescWordMagic] = 32'h0;
          params.k = 4'd0;
        end
        23: begin
          params.p0_vel = 32'h8000_0000;  // negative zero is not negative
          status = StatusOk;
        end
        24: begin
          // A list that starts exactly at the window base is inside
          words[DescWordDetLo] = 32'(WindowBase);
          write_dets(WindowBase, 4, -1);
          status = StatusOk;
        end
        default: begin
          // One detection below the window base is outside
          words[DescWordDetLo] = 32'(WindowBase - 16);
        end
      endcase
      write_desc(addr);
      push_desc(push_addr, params);
      expected.push_back(status);
      tags.push_back(expected_tag);
      addr += 64;
      tag++;
      // Keep the queue at most four deep like the real one
      while (desc_queue.size() >= 4) @(posedge clk);
    end
    wait_completions(expected.size(), 40_000, "descriptor checks");
    foreach (expected[i]) begin
      expect_compl($sformatf("descriptor check %0d", i), i, tags[i], expected[i]);
    end
    $display("descriptor checks: %0d completions checked", expected.size());
    foreach (step_log[i]) begin
      if (step_log[i].kind == StepSetup && i > 0 && step_log.size() < 2) fail("unexpected steps");
    end
  endtask

  // Detection list read error: the frame completes OK with the flag, every
  // detection counts as rejected and nothing is born.
  task automatic test_det_read_error();
    reset_bench();
    preset_tracks('{34});
    base_desc(21, 64'h0001_2000, 40, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 40, -1);
    error_beat[(64'h0001_2000>>3)+35] = 1'b1;
    push_desc(64'h0001_0000, default_params());
    wait_completions(1, 10_000, "detection read error");
    expect_compl("detection read error", 0, 21, StatusOk);
    if (compl_log.size() > 0) begin
      if (!compl_log[0].det_read_error || compl_log[0].rejected != 16'd40
          || compl_log[0].births != 16'd0 || compl_log[0].records != 16'd1) begin
        fail($sformatf(
             "detection read error: flag %0d rejected %0d births %0d records %0d",
             compl_log[0].det_read_error,
             compl_log[0].rejected,
             compl_log[0].births,
             compl_log[0].records
             ));
      end
    end
    if (beats_loaded >= 70)
      fail($sformatf("detection read error: %0d beats reached the store", beats_loaded));
  endtask

  // Budget ends a frame while its list is still being read with slow
  // responses (DR-4). Its beats must be dropped, its completion must wait for
  // them, and the next descriptor must read its own beats.
  task automatic test_budget_mid_load();
    int beats_at_end;
    reset_bench();
    preset_tracks('{32, 33, 34, 35});
    latency_low  = 30;
    latency_high = 40;
    // 200 detections is 25 bursts; budget 100 passes after SETUP and two PREDICTs
    base_desc(31, 64'h0001_4000, 200, 64'h0001_8000, 16, 100);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_4000, 200, -1);
    push_desc(64'h0001_0000, default_params());
    base_desc(32, 64'h0001_2000, 3, 64'h0001_9000, 16, 0);
    write_desc(64'h0001_0040);
    write_dets(64'h0001_2000, 3, -1);
    push_desc(64'h0001_0040, default_params());
    window_rd_beats   = 0;
    window_load_beats = 0;
    window_writes     = 0;
    window_open       = 1'b0;
    // The window is open from the end at the step boundary to the completion
    wait (u_dut.load_kill != '0);
    beats_at_end = beats_loaded;
    @(posedge clk);
    @(negedge clk);
    window_open = 1'b1;
    wait_completions(1, 20_000, "budget mid-load");
    window_open = 1'b0;
    wait_completions(2, 20_000, "budget mid-load");
    expect_compl("budget mid-load", 0, 31, StatusBudget);
    expect_compl("budget mid-load", 1, 32, StatusOk);
    if (compl_log.size() > 1) begin
      int charge;
      charge = CyclesSetup + 2 * CyclesPredict;
      if (compl_log[0].charge != 32'(charge) || compl_log[0].records != 0) begin
        fail($sformatf(
             "budget mid-load: charge %0d records %0d, expected %0d 0",
             compl_log[0].charge,
             compl_log[0].records,
             charge
             ));
      end
      if (compl_log[1].rejected != 0 || compl_log[1].births != 16'd3) begin
        fail($sformatf(
             "budget mid-load: next frame rejected %0d births %0d",
             compl_log[1].rejected,
             compl_log[1].births
             ));
      end
    end
    if (beats_at_end >= 400) fail("budget mid-load: the whole list was loaded");
    if (client_clears != 1) fail($sformatf("budget mid-load: %0d clears", client_clears));
    if (window_rd_beats == 0 || window_load_beats != 0 || window_writes != 0) begin
      fail($sformatf(
           "budget mid-load: %0d beats returned after the end, %0d reached the store, %0d written",
           window_rd_beats,
           window_load_beats,
           window_writes
           ));
    end
    $display("budget mid-load: %0d beats loaded, %0d returned after the end and dropped",
             beats_at_end, window_rd_beats);
  endtask

  // A partition fault during the GATE pass
  task automatic test_part_fault();
    reset_bench();
    preset_tracks('{40, 41});
    gate_steps_cfg[40] = 3;
    base_desc(41, 64'h0001_2000, 4, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 4, -1);
    push_desc(64'h0001_0000, default_params());
    wait (step_valid && step_req.kind == StepGate);
    @(negedge clk);
    access_refused = 1'b1;
    @(negedge clk);
    access_refused = 1'b0;
    wait_completions(1, 5_000, "partition fault");
    expect_compl("partition fault", 0, 41, StatusPartFault);
    if (client_clears != 1) fail("partition fault: tracks not cleared");
    foreach (step_log[i]) begin
      if (step_log[i].kind inside {StepAssoc, StepUpdate, StepBirth}) begin
        fail("partition fault: steps ran after the fault");
        break;
      end
    end
  endtask

  // Budget ends a frame in its UPDATE pass with records still queued for the
  // writer. The queued ones are dropped at the clear, the one on the bus
  // finishes before the completion, and the next frame finds no tracks.
  localparam int EndClearCycles = 4;  // last step end to the clear pulse

  task automatic test_budget_in_update();
    int last_done;
    int queued_at_clear;
    int starts_before;
    reset_bench();
    preset_tracks('{32, 33, 34, 35, 36, 37, 38, 39});
    drain_cycles = 80;
    room_limit   = 3;
    // SETUP, eight PREDICT, eight GATE steps and the ASSOC step make 665
    // cycles, so the fourth UPDATE passes the budget
    base_desc(33, 64'h0001_2000, 4, 64'h0001_8000, 16, 665 + 3 * CyclesUpdate);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 4, -1);
    push_desc(64'h0001_0000, default_params());
    base_desc(34, 64'h0001_3000, 2, 64'h0001_9000, 16, 0);
    write_desc(64'h0001_0040);
    write_dets(64'h0001_3000, 2, -1);
    push_desc(64'h0001_0040, default_params());
    wait (client_clear);
    queued_at_clear = pending_records;
    starts_before   = write_start_cycle.size();
    last_done       = (step_done_cycle.size() > 0) ? step_done_cycle[$] : 0;
    wait_completions(2, 20_000, "budget in update");
    expect_compl("budget in update", 0, 33, StatusBudget);
    expect_compl("budget in update", 1, 34, StatusOk);
    if (queued_at_clear == 0) fail("budget in update: no record queued at the end");
    if (clear_cycle.size() == 0 || clear_cycle[0] - last_done > EndClearCycles) begin
      fail($sformatf("budget in update: clear %0d cycles after the last step",
                     (clear_cycle.size() > 0) ? clear_cycle[0] - last_done : -1));
    end
    if (compl_log.size() > 1) begin
      int starts_first;
      if (compl_log[0].charge != 32'(665 + 4 * CyclesUpdate)) begin
        fail($sformatf("budget in update: charge %0d", compl_log[0].charge));
      end
      starts_first = 0;
      foreach (write_start_cycle[i]) begin
        if (write_start_cycle[i] > clear_cycle[0] && write_start_cycle[i] < compl_cycle[0]) begin
          fail($sformatf("budget in update: record started at %0d after the clear at %0d",
                         write_start_cycle[i], clear_cycle[0]));
        end
        if (write_start_cycle[i] < compl_cycle[0]) starts_first++;
      end
      if (starts_first != starts_before) fail("budget in update: records started after the end");
      if (compl_log[1].births != 16'd2 || compl_log[1].records != 16'd2) begin
        fail($sformatf("budget in update: next frame births %0d records %0d, expected 2 2",
                       compl_log[1].births, compl_log[1].records));
      end
      foreach (step_log[i]) begin
        if (step_start_cycle[i] > compl_cycle[0] && step_log[i].kind == StepPredict) begin
          fail("budget in update: next frame predicted a track of the ended frame");
          break;
        end
      end
      $display("budget in update: %0d records dropped, %0d written, completion %0d cycles after the clear",
               queued_at_clear, starts_before, compl_cycle[0] - clear_cycle[0]);
    end
  endtask

  // A partition fault while one frame drains and the next runs its PREDICT
  // pass ends both with PART_FAULT, and the frame after them finds no tracks.
  task automatic test_fault_in_drain();
    int fault_cycle;
    reset_bench();
    preset_tracks('{32, 33, 34, 35});
    drain_cycles = 60;
    base_desc(61, 64'h0001_2000, 3, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 3, -1);
    push_desc(64'h0001_0000, default_params());
    base_desc(62, 64'h0001_3000, 2, 64'h0001_9000, 16, 0);
    write_desc(64'h0001_0040);
    write_dets(64'h0001_3000, 2, -1);
    push_desc(64'h0001_0040, default_params());
    base_desc(63, 64'h0001_3000, 2, 64'h0001_9000, 16, 0);
    write_desc(64'h0001_0080);
    push_desc(64'h0001_0080, default_params());
    wait (step_valid && step_req.kind == StepPredict && frame_ctx.desc.tag == 32'd62);
    @(negedge clk);
    if (pending_records == 0) fail("fault in drain: no record of the first frame queued");
    access_refused = 1'b1;
    fault_cycle = cycle;
    @(negedge clk);
    access_refused = 1'b0;
    wait_completions(3, 20_000, "fault in drain");
    expect_compl("fault in drain", 0, 61, StatusPartFault);
    expect_compl("fault in drain", 1, 62, StatusPartFault);
    expect_compl("fault in drain", 2, 63, StatusOk);
    if (compl_log.size() > 2) begin
      int clear_after;
      clear_after = -1;
      foreach (clear_cycle[i]) begin
        if (clear_after < 0 && clear_cycle[i] >= fault_cycle) clear_after = clear_cycle[i];
      end
      foreach (write_start_cycle[i]) begin
        if (write_start_cycle[i] > clear_after && write_start_cycle[i] < compl_cycle[1]) begin
          fail($sformatf("fault in drain: record started at %0d after the clear at %0d",
                         write_start_cycle[i], clear_after));
        end
      end
      if (compl_log[2].births != 16'd2 || compl_log[2].records != 16'd2) begin
        fail($sformatf("fault in drain: last frame births %0d records %0d, expected 2 2",
                       compl_log[2].births, compl_log[2].records));
      end
      foreach (step_log[i]) begin
        if (step_start_cycle[i] > compl_cycle[1] && step_log[i].kind == StepPredict) begin
          fail("fault in drain: last frame predicted an old track");
          break;
        end
      end
    end
  endtask

  // Soft reset in mid-LOAD with the next descriptor fetched and two queued
  task automatic test_soft_reset();
    reset_bench();
    preset_tracks('{32, 40, 47});
    latency_low  = 20;
    latency_high = 30;
    for (int f = 0; f < 4; f++) begin
      base_desc(51 + f, 64'h0001_4000, 120, 64'h0001_8000, 16, 0);
      write_desc(64'h0001_0000 + 64 * f);
      push_desc(64'h0001_0000 + 64 * f, default_params());
    end
    write_dets(64'h0001_4000, 120, -1);
    wait (step_valid && step_req.kind == StepPredict && step_req.slot == 40);
    @(negedge clk);
    soft_reset = 1'b1;
    @(negedge clk);
    soft_reset = 1'b0;
    if (!soft_reset_busy) fail("soft reset: not busy");
    wait (!soft_reset_busy);
    repeat (2) @(posedge clk);
    if (compl_log.size() != 4)
      fail($sformatf("soft reset: %0d completions, expected 4", compl_log.size()));
    expect_compl("soft reset", 0, 51, StatusAborted);
    for (int f = 1; f < 4; f++) expect_compl("soft reset", f, 0, StatusAborted);
    if (client_clears != 1) fail("soft reset: tracks not cleared");
    if (desc_queue.size() != 0) fail("soft reset: queue not emptied");
    // A frame after the reset runs normally
    base_desc(60, 64'h0001_2000, 2, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0800);
    write_dets(64'h0001_2000, 2, -1);
    push_desc(64'h0001_0800, default_params());
    wait_completions(5, 5_000, "soft reset");
    expect_compl("soft reset", 4, 60, StatusOk);
    if (compl_log.size() > 4 && compl_log[4].births != 16'd2) fail("soft reset: next frame births");
  endtask

  // Two frames back to back with slow output writes: the second frame's
  // descriptor is read during the first, its SETUP follows the first BIRTH
  // pass at once, and the first frame drains beside the second one's steps.
  task automatic test_overlap();
    int setup_two;
    int birth_one_end;
    reset_bench();
    preset_tracks('{32, 33});
    drain_cycles = 60;
    base_desc(71, 64'h0001_2000, 3, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 3, -1);
    push_desc(64'h0001_0000, default_params());
    base_desc(72, 64'h0001_3000, 2, 64'h0001_9000, 16, 0);
    write_desc(64'h0001_0040);
    write_dets(64'h0001_3000, 2, -1);
    push_desc(64'h0001_0040, default_params());
    wait_completions(2, 10_000, "overlap");
    expect_compl("overlap", 0, 71, StatusOk);
    expect_compl("overlap", 1, 72, StatusOk);
    setup_two     = -1;
    birth_one_end = -1;
    foreach (step_log[i]) begin
      if (step_log[i].kind == StepSetup && i > 0) setup_two = step_start_cycle[i];
      if (step_log[i].kind == StepBirth && setup_two < 0) birth_one_end = step_start_cycle[i];
    end
    if (setup_two < 0 || compl_cycle.size() < 1 || setup_two > compl_cycle[0]) begin
      fail($sformatf(
           "overlap: second SETUP at %0d, first completion at %0d",
           setup_two,
           (compl_cycle.size() > 0) ? compl_cycle[0] : -1
           ));
    end
    if (setup_two - birth_one_end > 40) begin
      fail($sformatf("overlap: SETUP %0d cycles after the last BIRTH", setup_two - birth_one_end));
    end
    if (compl_log.size() > 1 && (compl_log[0].records != 16'd5 || compl_log[1].records != 16'd7)) begin
      fail($sformatf(
           "overlap: records %0d and %0d, expected 5 and 7",
           compl_log[0].records,
           compl_log[1].records
           ));
    end
    $display(
        "overlap: second SETUP %0d cycles after the last BIRTH start, %0d before the first completion",
        setup_two - birth_one_end, compl_cycle[0] - setup_two);
  endtask

  // The global enable gates the start of frames only
  task automatic test_global_enable();
    reset_bench();
    global_enable = 1'b0;
    base_desc(91, 64'h0001_2000, 2, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 2, -1);
    push_desc(64'h0001_0000, default_params());
    repeat (200) @(posedge clk);
    if (desc_queue.size() != 1 || step_log.size() != 0 || frame_busy) begin
      fail("global enable: a frame started while disabled");
    end
    if (!has_work) fail("global enable: queued descriptor not seen as work");
    global_enable = 1'b1;
    wait (step_log.size() != 0);
    global_enable = 1'b0;
    wait_completions(1, 5_000, "global enable");
    expect_compl("global enable", 0, 91, StatusOk);
  endtask

  // Births stop at a full partition and the rest are counted as dropped
  task automatic test_full_partition();
    int slots[$];
    reset_bench();
    for (int s = FirstSlot; s <= LastSlot - 2; s++) slots.push_back(s);
    preset_tracks(slots);
    base_desc(81, 64'h0001_2000, 7, 64'h0001_8000, 32, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 7, -1);
    push_desc(64'h0001_0000, default_params());
    wait_completions(1, 20_000, "full partition");
    expect_compl("full partition", 0, 81, StatusOk);
    if (compl_log.size() > 0 && (compl_log[0].births != 16'd2 || compl_log[0].births_dropped != 16'd5)) begin
      fail($sformatf(
           "full partition: births %0d dropped %0d, expected 2 5",
           compl_log[0].births,
           compl_log[0].births_dropped
           ));
    end
  endtask

  // Idle cycles between the end of a step and the next request of the same
  // frame. Inside a pass the next slot is found while the step runs, so one
  // cycle is left. A pass change must stay below the scheduler's eight-cycle
  // wait, or the client loses its turn. The list arrives during PREDICT and
  // no earlier frame drains, so neither LOAD nor DRAIN adds a wait.
  localparam int StepGapCycles = 1;
  localparam int PassGapCycles = 7;

  // Gaps of every step after the first, against the same-pass and
  // pass-change limits
  task automatic check_gaps(string name, int count);
    string pass_gaps;
    int    widest;
    if (step_ask_cycle.size() != count || step_done_cycle.size() != count) begin
      fail($sformatf("%s: %0d requests, %0d ends", name, step_ask_cycle.size(),
                     step_done_cycle.size()));
      return;
    end
    widest = 0;
    for (int i = 1; i < count; i++) begin
      int    gap;
      logic  same_pass;
      string step;
      gap = step_ask_cycle[i] - step_done_cycle[i-1] - 1;
      same_pass = step_log[i-1].kind == StepSetup
               || (step_log[i].kind == step_log[i-1].kind
                   && (step_log[i].kind == StepBirth || step_log[i].slot >= step_log[i-1].slot));
      step = step_name(step_log[i]);
      if (same_pass && gap > StepGapCycles) begin
        fail($sformatf("%s: %0d idle cycles before %s in a pass", name, gap, step));
      end else if (gap > PassGapCycles) begin
        fail($sformatf("%s: %0d idle cycles before %s at a pass change", name, gap, step));
      end
      if (same_pass && gap > widest) widest = gap;
      if (!same_pass) pass_gaps = {pass_gaps, $sformatf(" %0d", gap)};
    end
    $display("%s: %0d idle cycles inside a pass at most, at pass changes%s", name, widest,
             pass_gaps);
  endtask

  // Slot 36 loses detection 1 to slot 33 in the first ASSOC step of two
  // proposals and takes detection 2 in the second, beside slot 41.
  task automatic test_step_gaps();
    string expected[$];
    reset_bench();
    grant_at_once = 1'b1;
    step_delay    = 20;
    assoc_limit   = 2;
    preset_tracks('{33, 36, 40, 41});
    gate_steps_cfg[36] = 3;
    pair_dist[33][1]   = 1;
    pair_dist[36][1]   = 3;
    pair_dist[36][2]   = 4;
    pair_dist[41][4]   = 1;
    base_desc(95, 64'h0001_2000, 6, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 6, -1);
    push_desc(64'h0001_0000, default_params());
    wait_completions(1, 5_000, "step gaps");
    expected = '{
        "StepSetup 0",
        "StepPredict 33",
        "StepPredict 36",
        "StepPredict 40",
        "StepPredict 41",
        "StepGate 33",
        "StepGate 36",
        "StepGate 36+",
        "StepGate 36+",
        "StepGate 40",
        "StepGate 41",
        "StepAssoc 32",
        "StepAssoc 32",
        "StepUpdate 33",
        "StepUpdate 36",
        "StepUpdate 40",
        "StepUpdate 41",
        "StepBirth 0",
        "StepBirth 3",
        "StepBirth 5"
    };
    check_steps("step gaps", expected, 0);
    expect_compl("step gaps", 0, 95, StatusOk);
    check_gaps("step gaps", expected.size());
  endtask


  // TWO BUFFERS

  localparam logic [31:0] Five = 32'h40a0_0000;
  localparam logic [31:0] Six = 32'h40c0_0000;
  localparam logic [31:0] Ten = 32'h4120_0000;

  function automatic ovf_params_t range_params(logic [31:0] r_min, logic [31:0] r_max);
    ovf_params_t p;
    p = default_params();
    p.r_min = r_min;
    p.r_max = r_max;
    return p;
  endfunction

  task automatic expect_counts(string name, int index, int rejected, int births, int dropped,
                               bit read_error);
    if (index >= compl_log.size()) return;
    if (compl_log[index].rejected != 16'(rejected) || compl_log[index].births != 16'(births)
        || compl_log[index].births_dropped != 16'(dropped)
        || compl_log[index].det_read_error != read_error) begin
      fail($sformatf(
           "%s: completion %0d rejected %0d births %0d dropped %0d read error %0d, expected %0d %0d %0d %0d",
           name, index, compl_log[index].rejected, compl_log[index].births,
           compl_log[index].births_dropped, compl_log[index].det_read_error, rejected, births,
           dropped, read_error));
    end
  endtask

  // Index of the first SETUP after the given one, or the log size
  function automatic int next_setup(int from);
    for (int i = from + 1; i < step_log.size(); i++) begin
      if (step_log[i].kind == StepSetup) return i;
    end
    return step_log.size();
  endfunction

  // Three frames with different range limits and budgets (DA-1). Each list
  // loads while the frame before runs its passes, into the buffer that frame
  // does not use, and each frame keeps its own limits and reads its own list.
  // Frame 1 keeps ranges 2 to 6 of its 20, frame 2 ranges 5 to 10 of its 30,
  // frame 3 all 10. The partition fills in frame 3.
  task automatic test_next_load_beside_passes();
    int reads_before;
    reset_bench();
    preset_tracks('{32, 33});
    step_delay   = 60;
    latency_low  = 20;
    latency_high = 40;
    drain_cycles = 30;
    base_desc(101, 64'h0001_2000, 20, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 20, -1);
    push_desc(64'h0001_0000, range_params(One, Six));
    base_desc(102, 64'h0001_3000, 30, 64'h0001_9000, 8, 20_000);
    write_desc(64'h0001_0040);
    write_dets(64'h0001_3000, 30, -1);
    push_desc(64'h0001_0040, range_params(Five, Ten));
    base_desc(103, 64'h0001_4000, 10, 64'h0001_a000, 16, 5_000);
    write_desc(64'h0001_0080);
    write_dets(64'h0001_4000, 10, -1);
    push_desc(64'h0001_0080, default_params());
    reads_before = birth_reads;
    wait_completions(3, 40_000, "next load");
    expect_compl("next load", 0, 101, StatusOk);
    expect_compl("next load", 1, 102, StatusOk);
    expect_compl("next load", 2, 103, StatusOk);
    expect_counts("next load", 0, 15, 5, 0, 0);
    expect_counts("next load", 1, 24, 6, 0, 0);
    expect_counts("next load", 2, 0, 3, 7, 0);
    if (birth_reads - reads_before != 14) begin
      fail($sformatf("next load: %0d BIRTH read backs, expected 14", birth_reads - reads_before));
    end
    if (load_start_cycle.size() != 3 || promote_cycle.size() != 3) begin
      fail($sformatf("next load: %0d loads and %0d promotions", load_start_cycle.size(),
                     promote_cycle.size()));
      return;
    end
    if (load_start_buffer[0] == load_start_buffer[1] || load_start_buffer[2] != load_start_buffer[0]) begin
      fail("next load: a list did not go to the buffer its previous frame leaves free");
    end
    // Lists 2 and 3 start while the frame before is still before its BIRTH pass
    for (int f = 1; f < 3; f++) begin
      int birth_start;
      birth_start = -1;
      foreach (step_log[i]) begin
        if (birth_start < 0 && step_log[i].kind == StepBirth && step_start_cycle[i] > promote_cycle[f-1]) begin
          birth_start = step_start_cycle[i];
        end
      end
      if (birth_start < 0 || load_start_cycle[f] > birth_start) begin
        fail($sformatf("next load: list %0d started at %0d, the BIRTH pass before it at %0d", f + 1,
                       load_start_cycle[f], birth_start));
      end
      if (!promote_loaded[f]) fail($sformatf("next load: frame %0d ran before its list was in", f + 1));
    end
    $display("next load: lists 2 and 3 started %0d and %0d cycles before their frames ran",
             promote_cycle[1] - load_start_cycle[1], promote_cycle[2] - load_start_cycle[2]);
  endtask

  // Frame 1 runs four tracks with slow steps while frame 2's list loads.
  // Variant 0 reads list 2 cleanly, variant 1 gets SLVERR on one of its beats,
  // variant 2 has one of its bursts refused by the guard (DA-5). Frame 1 must
  // complete the same way in all three. Frame 2 reports its own error when
  // it runs, and frame 3 then runs normally.
  ovf_compl_t baseline_compl;
  string      baseline_steps[$];

  task automatic run_next_error(int variant, bit flood);
    string name;
    int    first_setup;
    int    second_setup;
    string steps[$];
    name = (variant == 0) ? "next list clean" : (variant == 1) ? "next list SLVERR" : "next list refused";
    if (flood) name = {name, " slow grants"};
    reset_bench();
    preset_tracks('{32, 34, 36, 38});
    step_delay   = flood ? 90 : 40;
    latency_low  = 20;
    latency_high = 40;
    drain_cycles = 20;
    base_desc(111, 64'h0001_2000, 6, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 6, -1);
    push_desc(64'h0001_0000, default_params());
    base_desc(112, 64'h0001_3000, 40, 64'h0001_9000, 16, 0);
    write_desc(64'h0001_0040);
    write_dets(64'h0001_3000, 40, -1);
    push_desc(64'h0001_0040, default_params());
    base_desc(113, 64'h0001_4000, 3, 64'h0001_a000, 16, 0);
    write_desc(64'h0001_0080);
    write_dets(64'h0001_4000, 3, -1);
    push_desc(64'h0001_0080, default_params());
    if (variant == 1) error_beat[(64'h0001_3000 >> 3) + 70] = 1'b1;
    if (variant == 2) refuse_addr = 64'h0001_3100;
    wait_completions(3, 40_000, name);
    expect_compl(name, 0, 111, StatusOk);
    expect_compl(name, 2, 113, StatusOk);
    first_setup  = next_setup(-1);
    second_setup = next_setup(first_setup);
    for (int i = first_setup; i < second_setup; i++) steps.push_back(step_name(step_log[i]));
    if (compl_log.size() < 3) return;
    if (variant == 0 && !flood) begin
      baseline_compl = compl_log[0];
      baseline_steps = steps;
      expect_compl(name, 1, 112, StatusOk);
      expect_counts(name, 1, 0, 6, 34, 0);
    end else begin
      if (compl_log[0] != baseline_compl) fail($sformatf("%s: frame 1 completion differs", name));
      if (steps != baseline_steps) fail($sformatf("%s: frame 1 steps differ", name));
    end
    if (variant == 1) begin
      expect_compl(name, 1, 112, StatusOk);
      expect_counts(name, 1, 40, 0, 0, 1);
      if (load_error_cycle.size() != 1 || load_error_cycle[0] > compl_cycle[0]) begin
        fail($sformatf("%s: read error not seen while frame 1 ran", name));
      end
    end
    if (variant == 2) begin
      int setups;
      expect_compl(name, 1, 112, StatusPartFault);
      if (refusals != 1 || promote_cycle.size() < 2 || refusal_cycle > promote_cycle[1]
          || refusal_cycle > compl_cycle[0]) begin
        fail($sformatf("%s: refusal not made while frame 1 ran", name));
      end
      setups = 0;
      foreach (step_log[i]) if (step_log[i].kind == StepSetup) setups++;
      if (setups != 2) fail($sformatf("%s: %0d SETUP steps, frame 2 must run none", name, setups));
      if (client_clears != 1 || clear_cycle[0] < compl_cycle[0]) begin
        fail($sformatf("%s: tracks must be cleared once, after frame 1 completed", name));
      end
      // Tracks were cleared, so frame 3 predicts nothing and births all three
      expect_counts(name, 2, 0, 3, 0, 0);
    end
    $display("%s: frame 1 completed at %0d, frame 2 with status %0d", name, compl_cycle[0],
             compl_log[1].status);
  endtask

  task automatic test_next_errors();
    run_next_error(0, 0);
    run_next_error(1, 0);
    run_next_error(2, 0);
    run_next_error(1, 1);
    run_next_error(2, 1);
  endtask

  // Frame n ends early while the list of frame n+1 is loaded, or still
  // loading. Only frame n's buffer is cleared and frame n+1 runs normally
  // on its own list: its 12 detections (or the first 16 of 150) are born
  // into the cleared partition.
  task automatic run_end_with_next(int variant);
    string name;
    int    count;
    name  = (variant == 0) ? "budget, next loaded" : (variant == 1) ? "fault, next loaded"
                                                   : "budget, next loading";
    count = (variant == 2) ? 150 : 12;
    reset_bench();
    preset_tracks('{32, 33, 34, 35, 36, 37, 38, 39});
    step_delay   = 30;
    latency_low  = (variant == 2) ? 30 : 10;
    latency_high = (variant == 2) ? 40 : 20;
    // A budget of 760 passes in the third UPDATE step, one of 200 in the
    // fourth PREDICT step
    base_desc(121, 64'h0001_2000, 4, 64'h0001_8000, 16,
              (variant == 1) ? 0 : (variant == 2) ? 200 : 760);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 4, -1);
    push_desc(64'h0001_0000, default_params());
    base_desc(122, 64'h0001_3000, count, 64'h0001_9000, 16, 0);
    write_desc(64'h0001_0040);
    write_dets(64'h0001_3000, count, -1);
    push_desc(64'h0001_0040, default_params());
    if (variant == 1) begin
      wait (step_valid && step_req.kind == StepGate && step_req.slot == 36);
      @(negedge clk);
      access_refused = 1'b1;
      @(negedge clk);
      access_refused = 1'b0;
    end
    wait_completions(2, 40_000, name);
    expect_compl(name, 0, 121, (variant == 1) ? StatusPartFault : StatusBudget);
    expect_compl(name, 1, 122, StatusOk);
    expect_counts(name, 1, 0, (count < 16) ? count : 16, (count < 16) ? 0 : count - 16, 0);
    if (load_start_cycle.size() != 2 || clear_mask.size() != 1) begin
      fail($sformatf("%s: %0d loads, %0d clears", name, load_start_cycle.size(), clear_mask.size()));
      return;
    end
    if (clear_mask[0] != ovf_buffer_mask_t'(1) << load_start_buffer[0]) begin
      fail($sformatf("%s: clear of buffers %b, frame 1 owns buffer %0d", name, clear_mask[0],
                     load_start_buffer[0]));
    end
    if (variant != 2 && promote_loaded.size() > 1 && !promote_loaded[1]) begin
      fail($sformatf("%s: the next list was not in before the end", name));
    end
    // The ended frame's reads are done, so the next list does not hold its
    // completion
    if (variant == 2 && (!clear_loading[0] || !compl_loading[0])) begin
      fail($sformatf("%s: the end or its completion came after the next list was in", name));
    end
  endtask

  task automatic test_end_with_next();
    run_end_with_next(0);
    run_end_with_next(1);
    run_end_with_next(2);
  endtask

  // Soft reset while frame 2's list loads beside frame 1: ABORTED for both
  // and for the queued one, no beat of the dropped list reaches a buffer,
  // both buffers are empty afterwards and a push after the reset runs.
  task automatic test_reset_next_load();
    reset_bench();
    preset_tracks('{32, 33, 34, 35});
    step_delay   = 60;
    latency_low  = 30;
    latency_high = 40;
    base_desc(131, 64'h0001_2000, 5, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 5, -1);
    push_desc(64'h0001_0000, default_params());
    base_desc(132, 64'h0001_3000, 150, 64'h0001_9000, 16, 0);
    write_desc(64'h0001_0040);
    write_dets(64'h0001_3000, 150, -1);
    push_desc(64'h0001_0040, default_params());
    base_desc(133, 64'h0001_4000, 2, 64'h0001_a000, 16, 0);
    write_desc(64'h0001_0080);
    push_desc(64'h0001_0080, default_params());
    wait (load_start_cycle.size() == 2);
    wait (beats_loaded >= 40);
    @(negedge clk);
    if (!u_dut.u_run.run_valid_q || u_dut.u_run.run_phase_q.name() == "RunBirth") begin
      fail("reset next load: frame 1 no longer before its BIRTH pass");
    end
    soft_reset = 1'b1;
    @(negedge clk);
    soft_reset = 1'b0;
    repeat (2) @(negedge clk);
    window_rd_beats   = 0;
    window_load_beats = 0;
    window_writes     = 0;
    window_open       = 1'b1;
    wait (!soft_reset_busy);
    window_open = 1'b0;
    repeat (2) @(posedge clk);
    if (compl_log.size() != 3) begin
      fail($sformatf("reset next load: %0d completions, expected 3", compl_log.size()));
    end
    expect_compl("reset next load", 0, 131, StatusAborted);
    expect_compl("reset next load", 1, 132, StatusAborted);
    expect_compl("reset next load", 2, 0, StatusAborted);
    if (window_rd_beats == 0 || window_load_beats != 0 || window_writes != 0) begin
      fail($sformatf("reset next load: %0d beats after the reset, %0d reached the store, %0d written",
                     window_rd_beats, window_load_beats, window_writes));
    end
    if (u_store.stored_q[0] != '0 || u_store.stored_q[1] != '0) fail("reset next load: a buffer kept its list");
    base_desc(134, 64'h0001_4000, 4, 64'h0001_a000, 16, 0);
    write_desc(64'h0001_0800);
    write_dets(64'h0001_4000, 4, -1);
    push_desc(64'h0001_0800, default_params());
    wait_completions(4, 10_000, "reset next load");
    expect_compl("reset next load", 3, 134, StatusOk);
    expect_counts("reset next load", 3, 0, 4, 0, 0);
    $display("reset next load: %0d beats of the dropped list returned after the reset", window_rd_beats);
  endtask

  // PAGE ENDS
  // A list that starts 48 bytes before a page end is read as a 6-beat burst
  // up to the page end, then from the start of the next page.
  task automatic test_list_page_end();
    string name;
    name = "list at a page end";
    reset_bench();
    base_desc(171, 64'h0001_2fd0, 10, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2fd0, 10, -1);
    push_desc(64'h0001_0000, default_params());
    wait_completions(1, 5_000, name);
    expect_compl(name, 0, 171, StatusOk);
    expect_counts(name, 0, 0, 10, 0, 0);
    if (take_addr.size() != 3 || take_addr[1] != 64'h0001_2fd0 || take_beats[1] != 6
        || take_addr[2] != 64'h0001_3000 || take_beats[2] != 14) begin
      fail($sformatf("%s: %0d requests, not the descriptor, 6 beats and 14 beats", name,
                     take_addr.size()));
    end
  endtask

  // WITHDRAWN REQUESTS
  // Requests taken from the given cycle on whose address lies in the range
  function automatic int takes_after(int from, longint first, longint bytes);
    int count;
    count = 0;
    foreach (take_cycle[i]) begin
      if (take_cycle[i] >= from && take_addr[i] >= first && take_addr[i] < first + bytes) begin
        count++;
      end
    end
    return count;
  endfunction

  // Sampled one cycle after the end: nothing is offered and the burst FIFO
  // holds the open bursts only
  task automatic check_withdrawn(string name);
    if (rd_req_valid) fail($sformatf("%s: request still offered after the end", name));
    if (int'(u_dut.u_rd.level_q) != bursts.size()) begin
      fail($sformatf("%s: burst FIFO holds %0d bursts, %0d are open", name, u_dut.u_rd.level_q,
                     bursts.size()));
    end
  endtask

  // Budget ends a frame while its list is read with every response held
  // for 1,500 cycles. Three bursts are open and the port takes no more, so
  // the fourth waits and is withdrawn. No burst of the ended list is taken
  // later, and the next frame loads its own list into the other buffer.
  task automatic test_budget_withdraw();
    string name;
    int    start;
    int    ended;
    name = "budget withdraws a list read";
    reset_bench();
    preset_tracks('{32, 33, 34, 35});
    latency_low  = 1500;
    latency_high = 1500;
    base_desc(141, 64'h0001_4000, 200, 64'h0001_8000, 16, 100);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_4000, 200, -1);
    push_desc(64'h0001_0000, default_params());
    base_desc(142, 64'h0001_2000, 3, 64'h0001_9000, 16, 0);
    write_desc(64'h0001_0040);
    write_dets(64'h0001_2000, 3, -1);
    push_desc(64'h0001_0040, default_params());
    start = cycle;
    while (take_cycle.size() < 4 && cycle - start < 5_000) @(negedge clk);
    ready_hold = 1'b1;
    while (u_dut.load_kill == '0 && cycle - start < 10_000) @(negedge clk);
    ended = cycle;
    if (!rd_req_valid || rd_req_ready || longint'(rd_req.addr) < 64'h0001_4000
        || bursts.size() != 3 || u_dut.load_kill == '0) begin
      fail($sformatf("%s: no list request waits behind three open bursts at the end", name));
    end
    @(negedge clk);
    check_withdrawn(name);
    repeat (20) @(negedge clk);
    ready_hold = 1'b0;
    wait_completions(2, 20_000, name);
    expect_compl(name, 0, 141, StatusBudget);
    expect_compl(name, 1, 142, StatusOk);
    expect_counts(name, 1, 0, 3, 0, 0);
    if (takes_after(ended, 64'h0001_4000, 200 * 16) != 0) begin
      fail($sformatf("%s: %0d bursts of the ended list taken after the end", name,
                     takes_after(ended, 64'h0001_4000, 200 * 16)));
    end
    if (takes_after(ended, 64'h0001_2000, 3 * 16) != 1 || load_start_buffer.size() != 2
        || load_start_buffer[1] == load_start_buffer[0]) begin
      fail($sformatf("%s: the next list was not read into the other buffer", name));
    end
  endtask

  // Soft reset while the next frame's list is read. Three bursts are open,
  // the oldest holding its last beat, and the fourth request waits at a port
  // that takes no more. The last beat arrives in the first cycle of the
  // reset, so the withdrawal meets a pop of the burst FIFO.
  task automatic test_reset_withdraw_pop();
    string name;
    int    start;
    int    reset_at;
    name = "soft reset withdraws a list read";
    reset_bench();
    preset_tracks('{32, 33, 34, 35});
    step_delay   = 60;
    latency_low  = 10;
    latency_high = 20;
    base_desc(151, 64'h0001_2000, 5, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 5, -1);
    push_desc(64'h0001_0000, default_params());
    base_desc(152, 64'h0001_3000, 150, 64'h0001_9000, 16, 0);
    write_desc(64'h0001_0040);
    write_dets(64'h0001_3000, 150, -1);
    push_desc(64'h0001_0040, default_params());
    base_desc(153, 64'h0001_4000, 2, 64'h0001_a000, 16, 0);
    write_desc(64'h0001_0080);
    push_desc(64'h0001_0080, default_params());
    start = cycle;
    while (load_start_cycle.size() < 2 && cycle - start < 5_000) @(negedge clk);
    last_held = 1'b1;
    while (takes_after(start, 64'h0001_3000, 150 * 16) < 3 && cycle - start < 10_000) begin
      @(negedge clk);
    end
    ready_hold = 1'b1;
    while (!(rd_req_valid && bursts.size() == 3 && bursts[0].sent == bursts[0].beats - 1)
           && cycle - start < 10_000) begin
      @(negedge clk);
    end
    if (!u_dut.u_run.run_valid_q || u_dut.u_run.run_phase_q.name() == "RunBirth") begin
      fail($sformatf("%s: frame 1 no longer before its BIRTH pass", name));
    end
    soft_reset = 1'b1;
    last_held  = 1'b0;
    beat_now   = 1'b1;
    reset_at   = cycle;
    @(negedge clk);
    soft_reset = 1'b0;
    beat_now   = 1'b0;
    if (!rd_beat_valid || !rd_beat.last || !rd_req_valid || rd_req_ready
        || u_dut.load_kill == '0) begin
      fail($sformatf("%s: the end does not meet the last beat of a burst", name));
    end
    @(negedge clk);
    check_withdrawn(name);
    repeat (20) @(negedge clk);
    ready_hold = 1'b0;
    while (soft_reset_busy && cycle - reset_at < 20_000) @(negedge clk);
    repeat (2) @(posedge clk);
    if (compl_log.size() != 3) begin
      fail($sformatf("%s: %0d completions, expected 3", name, compl_log.size()));
    end
    expect_compl(name, 0, 151, StatusAborted);
    expect_compl(name, 1, 152, StatusAborted);
    expect_compl(name, 2, 0, StatusAborted);
    if (takes_after(reset_at, 64'h0001_3000, 150 * 16) != 0) begin
      fail($sformatf("%s: %0d bursts of the dropped list taken after the reset", name,
                     takes_after(reset_at, 64'h0001_3000, 150 * 16)));
    end
    base_desc(154, 64'h0001_4000, 4, 64'h0001_a000, 16, 0);
    write_desc(64'h0001_0800);
    write_dets(64'h0001_4000, 4, -1);
    push_desc(64'h0001_0800, default_params());
    wait_completions(4, 10_000, name);
    expect_compl(name, 3, 154, StatusOk);
    expect_counts(name, 3, 0, 4, 0, 0);
  endtask

  // Soft reset while the next frame's descriptor fetch waits at a port that
  // takes nothing. The fetch is withdrawn, the reset ends without it, and no
  // descriptor read is taken after the reset.
  task automatic test_reset_withdraw_desc();
    string name;
    int    start;
    int    reset_at;
    name = "soft reset withdraws a descriptor fetch";
    reset_bench();
    preset_tracks('{32, 33});
    step_delay   = 60;
    latency_low  = 10;
    latency_high = 20;
    base_desc(161, 64'h0001_2000, 4, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 4, -1);
    push_desc(64'h0001_0000, default_params());
    base_desc(162, 64'h0001_3000, 4, 64'h0001_9000, 16, 0);
    write_desc(64'h0001_0040);
    write_dets(64'h0001_3000, 4, -1);
    push_desc(64'h0001_0040, default_params());
    // The first descriptor and its list are taken, then the port stops
    start = cycle;
    while (take_cycle.size() < 2 && cycle - start < 5_000) @(negedge clk);
    ready_hold = 1'b1;
    while (!(rd_req_valid && longint'(rd_req.addr) == 64'h0001_0040)
           && cycle - start < 10_000) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (!rd_req_valid || !u_dut.desc_busy) fail($sformatf("%s: no fetch waits at the port", name));
    soft_reset = 1'b1;
    reset_at   = cycle;
    @(negedge clk);
    soft_reset = 1'b0;
    @(negedge clk);
    check_withdrawn(name);
    if (u_dut.desc_busy) fail($sformatf("%s: descriptor read still busy", name));
    repeat (50) @(negedge clk);
    ready_hold = 1'b0;
    while (soft_reset_busy && cycle - reset_at < 20_000) @(negedge clk);
    repeat (2) @(posedge clk);
    if (compl_log.size() != 2) begin
      fail($sformatf("%s: %0d completions, expected 2", name, compl_log.size()));
    end
    expect_compl(name, 0, 161, StatusAborted);
    expect_compl(name, 1, 0, StatusAborted);
    if (takes_after(reset_at, 64'h0001_0040, 64) != 0) begin
      fail($sformatf("%s: the descriptor was read after the reset", name));
    end
    base_desc(163, 64'h0001_4000, 4, 64'h0001_a000, 16, 0);
    write_desc(64'h0001_0800);
    write_dets(64'h0001_4000, 4, -1);
    push_desc(64'h0001_0800, default_params());
    wait_completions(3, 10_000, name);
    expect_compl(name, 2, 163, StatusOk);
    expect_counts(name, 2, 0, 4, 0, 0);
  endtask

  // STEP REQUESTS AT AN EARLY END
  // A frame in its BIRTH pass has records queued behind a slow writer, and
  // its next BIRTH step waits while another client holds the engine. The
  // end arrives while it waits:
  //   0  soft reset, the engine stays held for 200 cycles
  //   1  soft reset, the engine is offered one cycle after the end reached
  //      the frame control, so the offer meets a withdrawn request
  //   2  soft reset, the engine is offered in the first cycle of the end, so
  //      the step runs and the frame ends after it
  //   3  partition fault, the engine stays held
  // Without a granted step the frame ends at once: the request is withdrawn,
  // the client is cleared, the queued records are dropped and no step runs
  // later. The completion is charged the steps granted before the end.
  localparam int EndAtOnceCycles = 4;  // end input to the clear pulse

  function automatic int births_granted();
    int count;
    count = 0;
    foreach (step_log[i]) if (step_log[i].kind == StepBirth) count++;
    return count;
  endfunction

  task automatic run_end_waiting(int variant);
    string       name;
    int          start;
    int          end_at;
    int          steps_before;
    int          charge_before;
    int          charge_expected;
    int          steps_after;
    ovf_status_e status;
    name = $sformatf("end while a step waits, variant %0d", variant);
    reset_bench();
    drain_cycles = 60;
    base_desc(171 + variant, 64'h0001_2000, 8, 64'h0001_8000, 16, 0);
    write_desc(64'h0001_0000);
    write_dets(64'h0001_2000, 8, -1);
    push_desc(64'h0001_0000, default_params());
    start = cycle;
    while (births_granted() < 2 && cycle - start < 5_000) @(negedge clk);
    grant_hold = 1'b1;
    while (!(step_valid && !step_grant && step_req.kind == StepBirth) && cycle - start < 5_000) begin
      @(negedge clk);
    end
    repeat (5) @(negedge clk);
    if (!step_valid || step_req.kind != StepBirth || engine_busy || pending_records == 0) begin
      fail($sformatf("%s: no BIRTH step waits with a record queued", name));
    end
    steps_before  = step_log.size();
    charge_before = 0;
    foreach (step_log[i]) charge_before += step_cycles(step_log[i].kind);

    // The end
    end_at = cycle;
    if (variant == 3) begin
      access_refused = 1'b1;
    end else begin
      soft_reset = 1'b1;
    end
    if (variant == 2) begin
      grant_hold    = 1'b0;
      grant_at_once = 1'b1;
    end
    @(negedge clk);
    soft_reset     = 1'b0;
    access_refused = 1'b0;
    if (variant == 1) begin
      grant_hold    = 1'b0;
      grant_at_once = 1'b1;
    end
    repeat (EndAtOnceCycles + 2) @(negedge clk);
    if (variant == 2) begin
      if (step_log.size() != steps_before + 1 || step_start_cycle[$] > end_at + 1) begin
        fail($sformatf("%s: the step offered in the first cycle of the end did not run", name));
      end
    end else begin
      if (step_valid) fail($sformatf("%s: step still requested after the end", name));
      if (clear_cycle.size() == 0 || clear_cycle[0] - end_at > EndAtOnceCycles) begin
        fail($sformatf("%s: client cleared %0d cycles after the end", name,
                       (clear_cycle.size() > 0) ? clear_cycle[0] - end_at : -1));
      end
      if (pending_records != 0) fail($sformatf("%s: queued records kept after the end", name));
    end
    if (lapsed_offers != ((variant == 1) ? 1 : 0)) begin
      fail($sformatf("%s: %0d offers lapsed", name, lapsed_offers));
    end
    repeat (200) @(negedge clk);
    grant_hold = 1'b0;
    wait_completions(1, 20_000, name);
    while (soft_reset_busy && cycle - end_at < 20_000) @(negedge clk);

    // Completion, steps and records after the end
    status          = (variant == 3) ? StatusPartFault : StatusAborted;
    charge_expected = charge_before + ((variant == 2) ? CyclesBirth : 0);
    expect_compl(name, 0, 171 + variant, status);
    if (compl_log.size() > 0 && compl_log[0].charge != 32'(charge_expected)) begin
      fail($sformatf("%s: charge %0d, expected %0d", name, compl_log[0].charge,
                     charge_expected));
    end
    steps_after = 0;
    foreach (step_start_cycle[i]) if (step_start_cycle[i] >= end_at) steps_after++;
    if (steps_after != ((variant == 2) ? 1 : 0)) begin
      fail($sformatf("%s: %0d steps granted after the end", name, steps_after));
    end
    if (clear_cycle.size() == 0) begin
      fail($sformatf("%s: client not cleared", name));
    end else begin
      if (variant == 2 && clear_cycle[0] - step_done_cycle[$] > EndAtOnceCycles) begin
        fail($sformatf("%s: client cleared %0d cycles after the last step", name,
                       clear_cycle[0] - step_done_cycle[$]));
      end
      foreach (write_start_cycle[i]) begin
        if (write_start_cycle[i] > clear_cycle[0]
            || (variant != 2 && write_start_cycle[i] > end_at + EndAtOnceCycles)) begin
          fail($sformatf("%s: record started at %0d, the end came at %0d and the clear at %0d",
                         name, write_start_cycle[i], end_at, clear_cycle[0]));
        end
      end
    end

    // The next frame runs on a cleared client
    base_desc(181 + variant, 64'h0001_3000, 4, 64'h0001_9000, 16, 0);
    write_desc(64'h0001_0800);
    write_dets(64'h0001_3000, 4, -1);
    push_desc(64'h0001_0800, default_params());
    wait_completions(2, 20_000, name);
    expect_compl(name, 1, 181 + variant, StatusOk);
    if (compl_log.size() > 1 && compl_log[1].births != 16'd4) begin
      fail($sformatf("%s: next frame births %0d, expected 4", name, compl_log[1].births));
    end
    $display("%s: %0d steps before the end, cleared %0d cycles after it", name, steps_before,
             (clear_cycle.size() > 0) ? clear_cycle[0] - end_at : -1);
  endtask

  task automatic test_end_waiting();
    for (int variant = 0; variant < 4; variant++) run_end_waiting(variant);
  endtask

  // WATCHDOG
  initial begin
    #20_000_000;
    fail("watchdog: test did not finish");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    errors = 0;
    void'($urandom(32'd2024));
    test_normal_frame();
    test_contested();
    test_assoc_rescan();
    test_desc_checks();
    test_det_read_error();
    test_budget_mid_load();
    test_part_fault();
    test_budget_in_update();
    test_fault_in_drain();
    test_soft_reset();
    test_overlap();
    test_full_partition();
    test_global_enable();
    test_step_gaps();
    test_next_load_beside_passes();
    test_next_errors();
    test_end_with_next();
    test_reset_next_load();
    test_list_page_end();
    test_budget_withdraw();
    test_reset_withdraw_pop();
    test_reset_withdraw_desc();
    test_end_waiting();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
