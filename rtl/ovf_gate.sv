// Gating and association: the gate side of GATE, ASSOC, UPDATE and BIRTH steps.
module ovf_gate
  import ovf_pkg::*;
  import ovf_gate_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                         clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                         rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  ovf_frame_ctx_t               frame_ctx_i        [Cfg.Clients],
  input  ovf_partition_t               partition_i        [Cfg.Clients],
  input  logic         [Cfg.Clients-1:0] client_clear_i,
  input  logic         [Cfg.Clients-1:0] assoc_start_i,
  input  logic                         step_accept_i,
  // Only the kind, client and detection of the accepted step are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  ovf_step_req_t                step_next_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                         step_start_i,
  input  ovf_step_req_t                step_i,
  input  logic                         step_done_i,
  // Only the PREDICT flags of the response are watched
  /* verilator lint_off UNUSEDSIGNAL */
  input  ovf_step_rsp_t                step_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic       [DetCountWidth-1:0] det_stored_i       [Cfg.Clients],
  input  f32_t                         fences_i           [Cfg.Clients][FencesPerClient],
  output logic         [Cfg.Clients-1:0] mark_rd_en_o,
  output logic     [FenceIndexWidth-1:0] mark_block_o,
  input  f32_t                         marks_i            [Cfg.Clients][MarksPerFence],
  output logic         [Cfg.Clients-1:0] det_rd_en_o,
  output logic            [DetWidth-1:0] det_rd_addr_o,
  input  ovf_det_t                     det_rd_data_i      [Cfg.Clients],
  output logic                         trk_valid_o,
  output ovf_trk_req_t                 trk_req_o,
  input  logic                         trk_ready_i,
  input  logic                         trk_rvalid_i,
  // Only the scratch words of the read rows are used
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic       [TrackRowWidth-1:0] trk_rdata_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                         res_req_valid_o,
  output ovf_residual_req_t            res_req_o,
  output logic                         batch_valid_o,
  output logic            [NumLanes-1:0] batch_mask_o,
  output logic                         batch_last_o,
  input  logic                         batch_ack_i,
  input  logic                         dist_valid_i,
  input  f32_t                         dist_i             [NumLanes],
  output logic                         gate_done_o,
  output ovf_gate_rsp_t                gate_rsp_o,
  output logic                         list_busy_o,
  output ovf_det_t                     birth_det_o,
  input  logic          [Cfg.Tracks-1:0] slot_valid_i,
  output logic          [Cfg.Tracks-1:0] slot_live_o,
  output logic          [Cfg.Tracks-1:0] slot_matched_o,
  output logic          [Cfg.Tracks-1:0] slot_npd_o,
  output logic          [Cfg.Tracks-1:0] slot_below_rmin_o,
  output logic         [Cfg.Clients-1:0] birth_next_valid_o,
  output logic            [DetWidth-1:0] birth_next_o       [Cfg.Clients],
  output logic       [DetCountWidth-1:0] det_taken_o        [Cfg.Clients]
);

  localparam int unsigned Clients    = Cfg.Clients;
  localparam int unsigned Tracks     = Cfg.Tracks;
  localparam int unsigned ClientBits = (Clients > 1) ? $clog2(Clients) : 1;
  localparam int unsigned SlotBits   = (Tracks > 1) ? $clog2(Tracks) : 1;
  localparam int unsigned ListAddrBits = SlotBits + ListWordWidth;
  localparam int unsigned ListWidth  = $bits(ovf_list_word_t);

  // STEP CONTROL
  ovf_gate_state_e        state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  ovf_step_req_t          step_q;      // UPDATE flags are not needed here
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ReadCountWidth-1:0] reads_total;
  logic [ReadCountWidth-1:0] reads_issued_q;
  logic [ReadCountWidth-1:0] reads_back_q;
  f32_t [2:0]             h_q;
  f32_t                   lo_q;
  f32_t                   hi_q;
  logic [DetWidth-1:0]    cursor_q;
  logic                   bounded_q;
  ovf_key_t               bound_q;
  logic [ListCountWidth-1:0] saved_count_q;
  logic                   saved_trunc_q;
  logic                   more_q;
  logic [ListWordWidth:0] issued_q;      // list words requested
  logic [ListWordWidth:0] taken_q;       // list words taken
  logic [ListWordWidth:0] words_q;       // list words to move
  f32_t                   match_distance_q;
  ovf_det_t               det_q;
  logic [$clog2(ResidualLatency+1)-1:0] timer_q;
  ovf_gate_rsp_t          rsp_q;
  logic                   done_q;
  logic                   write_cursor_q;   // row writes of a continued list
  logic                   write_state_q;
  logic                   store_busy_q;     // list words still to write
  logic [SlotWidth-1:0]   store_slot_q;
  ovf_det_t               birth_det_q;
  logic                   takes_part;
  logic [ClientBits-1:0]  client;

  assign client = step_q.client[ClientBits-1:0];

  // Only the index bits in use are read
  if (ClientBits < ClientWidth) begin : g_upper_client
    logic [ClientWidth-ClientBits-1:0] unused_client;

    assign unused_client = step_q.client[ClientWidth-1:ClientBits];
  end


  always_comb begin
    case (step_i.kind)
      StepGate, StepAssoc, StepBirth: takes_part = 1'b1;
      StepUpdate:                     takes_part = step_i.matched;
      default:                        takes_part = 1'b0;
    endcase
  end

  // Continuation steps also read the list state row
  assign reads_total = (step_q.kind == StepUpdate) ? ReadCountWidth'(1)
                     : step_q.first                ? ReadCountWidth'(2)
                     :                               ReadCountWidth'(3);

  // CANDIDATE LIST
  logic                   cand_clear;
  logic                   cand_restore;
  logic                   cand_load;
  logic                   cand_insert;
  ovf_key_t               cand_key;
  ovf_list_word_t         cand_word;
  logic [ListCountWidth-1:0] cand_count;
  logic                   cand_trunc;
  ovf_list_word_t         list_rdata_q;
  logic [ListPosWidth-1:0] pos_rdata;
  logic [ListPosWidth-1:0] pos_rdata_q;

  ovf_gate_cand u_cand (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .clear_i             (cand_clear),
    .restore_i           (cand_restore),
    .restore_count_i     (saved_count_q),
    .restore_truncated_i (saved_trunc_q),
    .load_i              (cand_load),
    .load_index_i        (taken_q[ListWordWidth-1:0]),
    .load_word_i         (list_rdata_q),
    .insert_i            (cand_insert),
    .key_i               (cand_key),
    .word_index_i        (issued_q[ListWordWidth-1:0]),
    .word_o              (cand_word),
    .count_o             (cand_count),
    .truncated_o         (cand_trunc)
  );

  logic [ListWordWidth:0] count_words;

  assign count_words = (ListWordWidth + 1)'((cand_count + ListCountWidth'(WordEntries - 1))
                                            >> WordPosWidth);

  // SCAN
  // The scan starts as the step operands land. Bound and gamma are used
  // only with the distances, well after the start.
  logic                 scan_start;
  logic                 scan_from_read;
  logic                 load_end;
  logic                 scan_done;
  logic                 scan_more;
  logic [DetWidth-1:0]  scan_cursor;
  logic                 scan_rd_en;
  logic [DetWidth-1:0]  scan_rd_addr;
  logic                 scan_res_valid;
  ovf_residual_req_t    scan_res;
  logic                 scan_batch_valid;
  logic [NumLanes-1:0]  scan_batch_mask;
  logic                 scan_batch_last;
  logic                 window_arrives;
  logic                 scan_mark_rd;

  assign window_arrives = trk_rvalid_i && state_q == GateRead
                       && gate_read_row(reads_back_q) == RowWindow;
  assign scan_start = scan_from_read || load_end || state_q == GateBoundTake;

  ovf_gate_scan u_scan (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_i         (scan_start),
    .first_i         (step_q.first),
    .h_i             (h_q),
    .lo_i            (lo_q),
    .hi_i            (hi_q),
    .cursor_i        (cursor_q),
    .bounded_i       (bounded_q),
    .bound_i         (bound_q),
    .gamma_i         (frame_ctx_i[client].params.gamma),
    .stored_i        (det_stored_i[client]),
    .fences_i        (fences_i[client]),
    .window_valid_i  (window_arrives),
    .window_lo_i     (trk_rdata_i[0+:WordWidth]),
    .mark_rd_en_o    (scan_mark_rd),
    .mark_block_o    (mark_block_o),
    .marks_i         (marks_i[client]),
    .done_o          (scan_done),
    .more_o          (scan_more),
    .cursor_o        (scan_cursor),
    .rd_en_o         (scan_rd_en),
    .rd_addr_o       (scan_rd_addr),
    .det_i           (det_rd_data_i[client]),
    .pass_valid_o    (cand_insert),
    .pass_key_o      (cand_key),
    .res_req_valid_o (scan_res_valid),
    .res_req_o       (scan_res),
    .batch_valid_o   (scan_batch_valid),
    .batch_mask_o    (scan_batch_mask),
    .batch_last_o    (scan_batch_last),
    .batch_ack_i     (batch_ack_i),
    .dist_valid_i    (dist_valid_i),
    .dist_i          (dist_i)
  );

  // DETECTION READS
  // BIRTH reads its detection as the engine accepts the step and UPDATE as
  // its held entry arrives, so the second read cycle of the buffers costs no
  // step time. The early BIRTH read makes up for the cycle in which the
  // engine registers gate_done_o.
  logic                  birth_det_rd;
  logic                  update_det_rd;
  logic                  fsm_det_rd;
  ovf_key_t              held_key;
  logic [ClientBits-1:0] read_client;

  assign held_key      = list_rdata_q[pos_rdata_q[WordPosWidth-1:0]].key;
  assign birth_det_rd  = state_q == GateIdle && step_accept_i && step_next_i.kind == StepBirth;
  assign update_det_rd = state_q == GateEntryTake;
  assign fsm_det_rd    = birth_det_rd || update_det_rd;
  assign read_client   = birth_det_rd ? step_next_i.client[ClientBits-1:0] : client;
  assign det_rd_addr_o = scan_rd_en ? scan_rd_addr
                       : birth_det_rd ? step_next_i.det
                       : held_key.addr;

  always_comb begin
    det_rd_en_o = '0;
    det_rd_en_o[read_client] = scan_rd_en || fsm_det_rd;
  end

  always_comb begin
    mark_rd_en_o = '0;
    mark_rd_en_o[client] = scan_mark_rd;
  end

  // MATCHING
  logic                     match_start;
  logic                     match_ending;
  logic                     match_done;
  logic                     match_more;
  logic                     match_rescan;
  logic [SlotWidth-1:0]     match_rescan_slot;
  logic [ProposalWidth-1:0] match_proposals;
  logic [Clients-1:0]       match_first_req;
  logic [SlotWidth-1:0]     match_first_slot [Clients];
  logic [ListWordWidth-1:0] match_first_word [Clients];
  logic                     match_list_req;
  logic [SlotWidth-1:0]     match_list_slot;
  logic [ListWordWidth-1:0] match_list_word;
  logic                     pos_wr;
  logic [SlotWidth-1:0]     pos_slot;
  logic [ListPosWidth-1:0]  pos_wdata;
  logic                     list_ready;
  logic                     slot_reset;

  // The matching starts as the engine accepts an ASSOC step. The engine
  // accepts none while the last GATE list is still being written.
  logic [ClientBits-1:0] match_client;

  assign match_start  = step_accept_i && step_next_i.kind == StepAssoc;
  assign match_client = step_next_i.client[ClientBits-1:0];

  logic [SlotWidth-1:0] part_first [Clients];
  logic [SlotWidth-1:0] part_last  [Clients];

  for (genvar c = 0; c < Clients; c++) begin : g_part
    assign part_first[c] = partition_i[c].first;
    assign part_last[c]  = partition_i[c].last;
  end
  assign list_ready  = state_q == GateDone && step_q.kind == StepGate && !more_q;
  assign slot_reset  = (step_done_i && step_i.kind == StepPredict)
                    || (step_start_i && step_i.kind == StepBirth);

  ovf_gate_match #(
    .Cfg (Cfg)
  ) u_match (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .client_clear_i     (client_clear_i),
    .pass_start_i       (assoc_start_i),
    .det_stored_i       (det_stored_i),
    .slot_valid_i       (slot_valid_i),
    .first_i            (part_first),
    .last_i             (part_last),
    .start_i            (match_start),
    .client_i           (ClientWidth'(match_client)),
    .ending_o           (match_ending),
    .done_o             (match_done),
    .more_o             (match_more),
    .rescan_o           (match_rescan),
    .rescan_slot_o      (match_rescan_slot),
    .proposals_o        (match_proposals),
    .slot_reset_i       (slot_reset),
    .slot_reset_slot_i  (step_i.slot),
    .list_ready_i       (list_ready),
    .list_slot_i        (step_q.slot),
    .list_filled_i      (cand_count != '0),
    .first_req_o        (match_first_req),
    .first_slot_o       (match_first_slot),
    .first_word_o       (match_first_word),
    .list_req_o         (match_list_req),
    .list_slot_o        (match_list_slot),
    .list_word_o        (match_list_word),
    .list_data_i        (list_rdata_q),
    .pos_wr_o           (pos_wr),
    .pos_slot_o         (pos_slot),
    .pos_o              (pos_wdata),
    .holds_o            (slot_matched_o),
    .birth_i            (step_start_i && step_i.kind == StepBirth),
    .birth_client_i     (step_i.client),
    .birth_det_i        (step_i.det),
    .birth_next_valid_o (birth_next_valid_o),
    .birth_next_o       (birth_next_o),
    .taken_o            (det_taken_o)
  );

  // LIST STORE AND HELD POSITIONS
  // One word of four entries per request. Read data is registered before
  // any use, because the macro output arrives late in the cycle.
  logic                    list_req;
  logic                    list_we;
  logic [SlotWidth-1:0]    list_slot;
  logic [ListWordWidth-1:0] list_word;
  logic [ListAddrBits-1:0] list_addr;
  logic [ListWidth-1:0]    list_rdata;
  logic                    list_fsm_rd;
  logic                    list_fsm_wr;
  logic                    match_first;   // first read of an ASSOC step
  logic                    match_read;

  assign list_fsm_rd = (state_q == GateLoad && issued_q < words_q)
                    || state_q == GateBound || state_q == GateEntryRead;
  assign list_fsm_wr = store_busy_q && issued_q < count_words;
  assign match_first = match_start && match_first_req[match_client];
  assign match_read  = match_first || match_list_req;
  assign list_req    = match_read || list_fsm_rd || list_fsm_wr;
  assign list_we     = list_fsm_wr;
  assign list_slot   = match_first    ? match_first_slot[match_client]
                     : match_list_req ? match_list_slot
                     : store_busy_q   ? store_slot_q
                     : step_q.slot;
  assign list_word   = match_first    ? match_first_word[match_client]
                     : match_list_req ? match_list_word
                     : (state_q == GateEntryRead) ? ListWordWidth'(pos_rdata_q >> WordPosWidth)
                     : (state_q == GateBound) ? ListWordWidth'(ListWords - 1)
                     : issued_q[ListWordWidth-1:0];
  assign list_addr   = {list_slot[SlotBits-1:0], list_word};

  ovf_sram_1p #(
    .Depth (Tracks * ListWords),
    .Width (ListWidth)
  ) u_lists (
    .clk_i   (clk_i),
    .req_i   (list_req),
    .we_i    (list_we),
    .addr_i  (list_addr),
    .wdata_i (cand_word),
    .wmask_i ('1),
    .rdata_o (list_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_rdata_q <= '0;
    end else begin
      list_rdata_q <= ovf_list_word_t'(list_rdata);
    end
  end

  // HELD POSITIONS
  ovf_sram_1p #(
    .Depth (Tracks),
    .Width (ListPosWidth)
  ) u_pos (
    .clk_i   (clk_i),
    .req_i   (pos_wr || (state_q == GateIdle && step_start_i && step_i.kind == StepUpdate)),
    .we_i    (pos_wr),
    .addr_i  (pos_wr ? pos_slot[SlotBits-1:0] : step_i.slot[SlotBits-1:0]),
    .wdata_i (pos_wdata),
    .wmask_i ('1),
    .rdata_o (pos_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_rdata_q <= '0;
    end else begin
      pos_rdata_q <= pos_rdata;
    end
  end

  if (SlotBits < SlotWidth) begin : g_upper_slot
    logic [3*(SlotWidth-SlotBits)-1:0] unused_slot;

    assign unused_slot = {step_q.slot[SlotWidth-1:SlotBits], pos_slot[SlotWidth-1:SlotBits],
                          list_slot[SlotWidth-1:SlotBits]};
  end

  // TRACK PORT
  // A GATE step asks for its first row in the start cycle, which the GATE
  // microcode leaves free of engine reads.
  logic early_read;

  assign early_read = state_q == GateIdle && step_start_i && step_i.kind == StepGate;

  ovf_gate_port u_port (
    .state_i        (state_q),
    .early_read_i   (early_read),
    .write_cursor_i (write_cursor_q),
    .write_state_i  (write_state_q),
    .client_i       (early_read ? step_i.client : step_q.client),
    .slot_i         (early_read ? step_i.slot : step_q.slot),
    .reads_issued_i (early_read ? '0 : reads_issued_q),
    .reads_total_i  (reads_total),
    .cursor_i       (cursor_q),
    .bounded_i      (bounded_q),
    .bound_i        (bound_q),
    .count_i        (cand_count),
    .truncated_i    (cand_trunc),
    .valid_o        (trk_valid_o),
    .req_o          (trk_req_o)
  );

  // STEP SEQUENCE
  logic [ListWordWidth:0] saved_words;

  assign saved_words = (ListWordWidth + 1)'((saved_count_q + ListCountWidth'(WordEntries - 1))
                                            >> WordPosWidth);

  assign cand_clear     = state_q == GateRead && reads_back_q == reads_total && !store_busy_q
                       && step_q.kind == StepGate;
  assign scan_from_read = cand_clear && step_q.first && !step_q.rescan;
  // A list word is taken two cycles after its request
  logic load_wait_q;
  logic load_take_q;

  assign load_end     = state_q == GateLoad && taken_q == words_q && !load_wait_q && !load_take_q;
  assign cand_load    = state_q == GateLoad && load_take_q;
  assign cand_restore = load_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= GateIdle;
      step_q         <= '0;
      reads_issued_q <= '0;
      reads_back_q   <= '0;
      h_q            <= '0;
      lo_q           <= '0;
      hi_q           <= '0;
      cursor_q       <= '0;
      bounded_q      <= 1'b0;
      bound_q        <= '0;
      saved_count_q  <= '0;
      saved_trunc_q  <= 1'b0;
      more_q         <= 1'b0;
      issued_q       <= '0;
      taken_q        <= '0;
      words_q        <= '0;
      load_wait_q    <= 1'b0;
      load_take_q    <= 1'b0;
      match_distance_q <= '0;
      det_q          <= '0;
      timer_q        <= '0;
      rsp_q          <= '0;
      done_q         <= 1'b0;
      birth_det_q    <= '0;
      write_cursor_q <= 1'b0;
      write_state_q  <= 1'b0;
      store_busy_q   <= 1'b0;
      store_slot_q   <= '0;
    end else begin
      done_q <= 1'b0;

      // Read data comes back in issue order
      if (trk_rvalid_i && state_q == GateRead) begin
        reads_back_q <= reads_back_q + 1'b1;
        case (gate_read_row(reads_back_q))
          RowPredict: begin
            h_q <= {trk_rdata_i[2*WordWidth+:WordWidth], trk_rdata_i[WordWidth+:WordWidth],
                    trk_rdata_i[0+:WordWidth]};
          end
          RowWindow: begin
            lo_q     <= trk_rdata_i[0+:WordWidth];
            hi_q     <= trk_rdata_i[WordWidth+:WordWidth];
            cursor_q <= trk_rdata_i[3*WordWidth+:DetWidth];
          end
          default: begin
            bound_q       <= '{distance: trk_rdata_i[0+:WordWidth],
                               addr:     trk_rdata_i[WordWidth+:DetWidth]};
            saved_count_q <= trk_rdata_i[WordWidth+StateCountLsb+:ListCountWidth];
            bounded_q     <= trk_rdata_i[WordWidth+StateBoundBit];
            saved_trunc_q <= trk_rdata_i[WordWidth+StateTruncBit];
          end
        endcase
      end

      case (state_q)
        GateIdle: begin
          if (step_start_i && takes_part) begin
            step_q         <= step_i;
            reads_issued_q <= (early_read && trk_ready_i) ? ReadCountWidth'(1) : '0;
            reads_back_q   <= '0;
            rsp_q          <= '0;
            more_q         <= 1'b0;
            timer_q        <= $bits(timer_q)'(DetReadLatency - 2);
            case (step_i.kind)
              StepBirth: state_q <= GateDetWait;
              StepAssoc: state_q <= GateMatch;
              default:   state_q <= GateRead;
            endcase
          end
        end

        GateRead: begin
          if (trk_valid_o && trk_ready_i) begin
            reads_issued_q <= reads_issued_q + 1'b1;
          end
          if (reads_back_q == reads_total && !store_busy_q) begin
            issued_q    <= '0;
            taken_q     <= '0;
            load_wait_q <= 1'b0;
            load_take_q <= 1'b0;
            if (step_q.kind == StepUpdate) begin
              state_q <= GateEntryRead;
            end else if (step_q.first && step_q.rescan) begin
              bounded_q <= 1'b1;
              state_q   <= GateBound;
            end else if (step_q.first) begin
              bounded_q <= 1'b0;
              state_q   <= GateScan;
            end else begin
              words_q <= saved_words;
              state_q <= GateLoad;
            end
          end
        end

        // Words of the list kept by the previous step
        GateLoad: begin
          if (issued_q < words_q) begin
            issued_q <= issued_q + 1'b1;
          end
          load_wait_q <= issued_q < words_q;
          load_take_q <= load_wait_q;
          if (load_take_q) begin
            taken_q <= taken_q + 1'b1;
          end
          if (load_end) begin
            state_q <= GateScan;
          end
        end

        // The last key of a truncated list is entry 31 of the full list
        GateBound: begin
          state_q <= GateBoundWait;
        end

        GateBoundWait: begin
          state_q <= GateBoundTake;
        end

        GateBoundTake: begin
          bound_q <= list_rdata_q[WordEntries-1].key;
          state_q <= GateScan;
        end

        // The list words are written behind the step end, so only the
        // row writes of a continued list remain in the step.
        GateScan: begin
          if (scan_done) begin
            more_q         <= scan_more;
            cursor_q       <= scan_cursor;
            write_cursor_q <= scan_more;
            write_state_q  <= scan_more;
            rsp_q.more     <= scan_more;
            issued_q       <= '0;
            store_busy_q   <= 1'b1;
            store_slot_q   <= step_q.slot;
            state_q        <= scan_more ? GateStore : GateDone;
          end
        end

        GateStore: begin
          if (!write_cursor_q && (!write_state_q || trk_ready_i)) begin
            state_q <= GateDone;
          end
        end

        GateEntryRead: begin
          state_q <= GateEntryWait;
        end

        GateEntryWait: begin
          state_q <= GateEntryTake;
        end

        GateEntryTake: begin
          match_distance_q <= held_key.distance;
          timer_q <= $bits(timer_q)'(DetReadLatency - 1);
          state_q <= GateDetWait;
        end

        GateDetWait: begin
          det_q <= det_rd_data_i[client];
          if (timer_q != '0) begin
            timer_q <= timer_q - 1'b1;
          end else if (step_q.kind == StepBirth) begin
            birth_det_q     <= det_rd_data_i[client];
            rsp_q.det_index <= 32'(det_rd_data_i[client].index);
            state_q         <= GateDone;
          end else begin
            state_q <= GateResidual;
          end
        end

        GateResidual: begin
          timer_q <= $bits(timer_q)'(ResidualLatency);
          state_q <= GateResWait;
        end

        GateResWait: begin
          if (timer_q == '0) begin
            state_q <= GateBatch;
          end else begin
            timer_q <= timer_q - 1'b1;
          end
        end

        GateBatch: begin
          if (batch_ack_i) begin
            rsp_q.det_index <= 32'(det_q.index);
            rsp_q.distance  <= match_distance_q;
            state_q         <= GateDone;
          end
        end

        GateMatch: begin
          if (match_done) begin
            state_q <= GateIdle;
          end
        end

        default: begin
          state_q <= GateIdle;
        end
      endcase

      // The matching unit tells the end one cycle ahead, from the start cycle
      // of the step on
      if (match_ending) begin
        done_q <= 1'b1;
      end

      // List store writer
      if (store_busy_q) begin
        if (issued_q < count_words) begin
          issued_q <= issued_q + 1'b1;
        end
        if (issued_q + 1'b1 >= count_words) begin
          store_busy_q <= 1'b0;
        end
      end

      if (trk_valid_o && trk_ready_i && state_q == GateStore) begin
        if (write_cursor_q) begin
          write_cursor_q <= 1'b0;
        end else begin
          write_state_q <= 1'b0;
        end
      end
    end
  end

  assign gate_done_o = done_q || state_q == GateDone;
  assign birth_det_o = birth_det_q;
  assign list_busy_o = store_busy_q;

  always_comb begin
    gate_rsp_o = rsp_q;
    if (state_q == GateMatch) begin
      gate_rsp_o.more      = match_more;
      gate_rsp_o.rescan    = match_rescan;
      gate_rsp_o.slot      = match_rescan_slot;
      gate_rsp_o.proposals = match_proposals;
    end
  end

  // RESIDUALS AND BATCHES
  always_comb begin
    res_req_valid_o = scan_res_valid;
    res_req_o       = scan_res;
    batch_valid_o   = scan_batch_valid;
    batch_mask_o    = scan_batch_mask;
    batch_last_o    = scan_batch_last;
    if (state_q == GateResidual) begin
      res_req_valid_o = 1'b1;
      res_req_o = '{
        z:         {det_q.doppler, det_q.azimuth, det_q.range},
        h:         h_q,
        lane:      '0,
        all_lanes: 1'b1
      };
    end
    if (state_q == GateBatch) begin
      batch_valid_o = 1'b1;
      batch_mask_o  = '1;
      batch_last_o  = 1'b1;
    end
  end

  // SLOT FLAGS
  ovf_gate_slots #(
    .Cfg (Cfg)
  ) u_slots (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .predict_end_i  (step_done_i && (step_i.kind == StepPredict)),
    .predict_slot_i (step_i.slot),
    .npd_i          (step_rsp_i.npd),
    .below_rmin_i   (step_rsp_i.below_rmin),
    .live_o         (slot_live_o),
    .npd_o          (slot_npd_o),
    .below_rmin_o   (slot_below_rmin_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_start_when_idle: assert property (step_start_i && takes_part |-> state_q == GateIdle);
  a_rvalid_expected: assert property (trk_rvalid_i |-> state_q == GateRead && reads_back_q < reads_issued_q);
  a_one_det_reader: assert property (!(scan_rd_en && fsm_det_rd));
  a_one_list_user: assert property (!(match_read && (list_fsm_rd || list_fsm_wr)));
  a_batch_held: assert property (batch_valid_o && !batch_ack_i |=> batch_valid_o);
  a_dist_in_gate_step: assert property (dist_valid_i |-> state_q == GateScan);
  a_client_in_range: assert property (state_q != GateIdle |-> 32'(step_q.client) < Clients);
  a_slot_in_range: assert property (state_q != GateIdle |-> 32'(step_q.slot) < Tracks);
  a_rescan_full: assert property (state_q == GateBoundTake |-> list_rdata_q[WordEntries-1].last
                                  && list_rdata_q[WordEntries-1].truncated);
  a_match_held: assert property (state_q == GateEntryTake |-> slot_matched_o[step_q.slot[SlotBits-1:0]]);
  a_match_stored: assert property (update_det_rd |-> 32'(held_key.addr) < 32'(det_stored_i[client]));
  a_writes_in_store: assert property (write_cursor_q || write_state_q |-> state_q == GateStore);
  a_store_count: assert property (store_busy_q |=> $stable(cand_count));
  a_store_alone: assert property (store_busy_q |-> !list_fsm_rd && !match_read);
  a_match_accept_idle: assert property (match_start |-> !store_busy_q && state_q == GateIdle);
  a_birth_accept_idle: assert property (step_accept_i && step_next_i.kind == StepBirth
                                        |-> state_q == GateIdle);
  a_match_done_in_step: assert property (match_done |-> state_q == GateMatch && done_q);
`endif

endmodule
