// Gating and association state, and the gate side of GATE, PICK, UPDATE and BIRTH steps.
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
  input  logic                         step_start_i,
  input  ovf_step_req_t                step_i,
  input  logic                         step_done_i,
  // Only the PREDICT flags of the response are watched
  /* verilator lint_off UNUSEDSIGNAL */
  input  ovf_step_rsp_t                step_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic       [DetCountWidth-1:0] det_stored_i       [Cfg.Clients],
  input  f32_t                         fences_i           [Cfg.Clients][FencesPerClient],
  output logic         [Cfg.Clients-1:0] det_rd_en_o,
  output logic            [DetWidth-1:0] det_rd_addr_o,
  input  ovf_det_t                     det_rd_data_i      [Cfg.Clients],
  output logic                         trk_valid_o,
  output ovf_trk_req_t                 trk_req_o,
  input  logic                         trk_ready_i,
  input  logic                         trk_rvalid_i,
  // The upper cursor bits are always zero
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
  output ovf_det_t                     birth_det_o,
  output logic          [Cfg.Tracks-1:0] slot_live_o,
  output logic          [Cfg.Tracks-1:0] slot_matched_o,
  output logic          [Cfg.Tracks-1:0] slot_npd_o,
  output logic          [Cfg.Tracks-1:0] slot_below_rmin_o,
  input  logic            [DetWidth-1:0] birth_cursor_i     [Cfg.Clients],
  output logic         [Cfg.Clients-1:0] birth_next_valid_o,
  output logic            [DetWidth-1:0] birth_next_o       [Cfg.Clients]
);

  localparam int unsigned Clients    = Cfg.Clients;
  localparam int unsigned Tracks     = Cfg.Tracks;
  localparam int unsigned Detections = Cfg.Detections;
  localparam int unsigned DetAddrBits = $clog2(Detections);
  localparam int unsigned ClientBits = (Clients > 1) ? $clog2(Clients) : 1;
  localparam int unsigned SlotBits   = (Tracks > 1) ? $clog2(Tracks) : 1;
  localparam int unsigned BlockBits  = $clog2(Detections / FenceStride);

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
  logic [31:0]            near_det_q;
  f32_t                   near_dist_q;
  ovf_near_list_t         list_q;
  ovf_span_t              span_q;
  logic                   walk_q;        // this step takes its candidate from the list
  logic [ListCountWidth-1:0] check_q;
  logic [BlockBits-1:0]   block_q;
  ovf_det_t               det_q;
  logic                   matched_q;
  logic [$clog2(ResidualLatency+1)-1:0] timer_q;
  ovf_gate_rsp_t          rsp_q;
  logic                   done_q;
  ovf_det_t               birth_det_q;
  logic                   scan_start;
  logic                   takes_part;
  logic [ClientBits-1:0]  client;
  logic [SlotBits-1:0]    slot;

  assign client = step_q.client[ClientBits-1:0];
  assign slot   = step_q.slot[SlotBits-1:0];

  always_comb begin
    takes_part = 1'b0;
    case (step_i.kind)
      StepGate, StepPick, StepBirth: takes_part = 1'b1;
      StepUpdate:                    takes_part = step_i.matched;
      default:                       takes_part = 1'b0;
    endcase
  end

  // Rows read per step kind, in issue order
  always_comb begin
    case (step_q.kind)
      StepGate:   reads_total = ReadCountWidth'(5);
      StepUpdate: reads_total = ReadCountWidth'(2);
      StepPick:   reads_total = ReadCountWidth'(1);
      default:    reads_total = '0;
    endcase
  end

  // SCAN
  logic                 scan_done;
  logic                 scan_more;
  logic                 scan_hit;
  logic [DetWidth-1:0]  scan_cursor;
  logic [31:0]          scan_near_det;
  f32_t                 scan_near_dist;
  ovf_near_list_t       scan_list;
  ovf_span_t            scan_span;
  logic                 scan_rd_en;
  logic [DetWidth-1:0]  scan_rd_addr;
  logic [DetWidth-1:0]  scan_ret_addr;
  logic                 scan_wr_en;
  logic [DetWidth-1:0]  scan_wr_addr;
  ovf_best_t            scan_wr_data;
  logic                 scan_res_valid;
  ovf_residual_req_t    scan_res;
  logic                 scan_batch_valid;
  logic [NumLanes-1:0]  scan_batch_mask;
  logic                 scan_batch_last;
  ovf_best_t            best_rdata;
  logic                 best_wr;
  logic [DetWidth-1:0]  best_wr_addr;
  ovf_best_t            best_wr_data;
  logic                 ret_matched;
  logic                 ret_fresh;

  logic [DetAddrBits-1:0] ret_index;
  logic [DetAddrBits-1:0] wr_index;

  assign ret_index = scan_ret_addr[DetAddrBits-1:0];

  // Buffer addresses stay below Detections, so these bits are zero in small builds
  if (DetAddrBits < DetWidth) begin : g_upper_addr
    logic [2*(DetWidth-DetAddrBits)-1:0] unused_upper;

    assign unused_upper = {scan_ret_addr[DetWidth-1:DetAddrBits],
                           best_wr_addr[DetWidth-1:DetAddrBits]};
  end

  ovf_gate_scan u_scan (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_i         (scan_start),
    .slot_i          (step_q.slot),
    .round_i         (step_q.round),
    .first_i         (step_q.first),
    .h_i             (h_q),
    .lo_i            (lo_q),
    .hi_i            (hi_q),
    .cursor_i        (cursor_q),
    .near_det_i      (near_det_q),
    .near_dist_i     (near_dist_q),
    .list_i          (list_q),
    .span_i          (span_q),
    .gamma_i         (frame_ctx_i[client].params.gamma),
    .stored_i        (det_stored_i[client]),
    .fences_i        (fences_i[client]),
    .done_o          (scan_done),
    .more_o          (scan_more),
    .hit_o           (scan_hit),
    .cursor_o        (scan_cursor),
    .near_det_o      (scan_near_det),
    .near_dist_o     (scan_near_dist),
    .list_o          (scan_list),
    .span_o          (scan_span),
    .rd_en_o         (scan_rd_en),
    .rd_addr_o       (scan_rd_addr),
    .ret_addr_o      (scan_ret_addr),
    .det_i           (det_rd_data_i[client]),
    .best_i          (best_rdata),
    .det_matched_i   (ret_matched),
    .det_fresh_i     (ret_fresh),
    .wr_en_o         (scan_wr_en),
    .wr_addr_o       (scan_wr_addr),
    .wr_data_o       (scan_wr_data),
    .res_req_valid_o (scan_res_valid),
    .res_req_o       (scan_res),
    .batch_valid_o   (scan_batch_valid),
    .batch_mask_o    (scan_batch_mask),
    .batch_last_o    (scan_batch_last),
    .batch_ack_i     (batch_ack_i),
    .dist_valid_i    (dist_valid_i),
    .dist_i          (dist_i)
  );

  // NEAR LIST
  ovf_near_t              check_entry;
  logic                   check_matched;
  logic                   check_fresh;
  logic                   check_last;
  logic [Tracks-1:0]      list_valid;   // the slot scanned its window in this association

  assign check_entry = list_q.entry[check_q];
  assign check_last  = !(check_q + 1'b1 < list_q.count);

  // DETECTION AND ASSOCIATION READS
  logic                fsm_det_rd;
  logic [DetWidth-1:0] fsm_det_addr;
  logic                det_rd;
  logic [DetWidth-1:0] det_addr;
  logic                near_ok;
  logic                pick_match;

  always_comb begin
    fsm_det_rd   = (state_q == GateDetRead) && (step_q.kind != StepPick || near_ok);
    fsm_det_addr = near_det_q[DetWidth-1:0];
    if (state_q == GateReportRead) begin
      fsm_det_rd   = !check_matched;
      fsm_det_addr = check_entry.addr;
    end else if (step_q.kind == StepBirth) begin
      fsm_det_addr = step_q.det;
    end
  end

  assign det_rd   = scan_rd_en || fsm_det_rd;
  assign det_addr = scan_rd_en ? scan_rd_addr : fsm_det_addr;
  assign near_ok  = (near_det_q != NoDetection) && (near_det_q < 32'(det_stored_i[client]));

  assign det_rd_addr_o = det_addr;
  always_comb begin
    det_rd_en_o = '0;
    det_rd_en_o[client] = det_rd;
  end

  // Best pair writes of the scan and of the list report
  assign best_wr      = scan_wr_en || (state_q == GateReportWrite);
  assign best_wr_addr = scan_wr_en ? scan_wr_addr : check_entry.addr;
  assign best_wr_data = scan_wr_en ? scan_wr_data
                                   : '{distance: check_entry.distance, slot: step_q.slot,
                                       round: step_q.round};
  assign wr_index     = best_wr_addr[DetAddrBits-1:0];

  // ASSOCIATION STORE
  logic gate_end;
  logic pick_end;
  logic near_fresh;
  logic near_barred;

  assign gate_end = (state_q == GateDone) && (step_q.kind == StepGate) && !rsp_q.more;
  assign pick_end = (state_q == GateDone) && (step_q.kind == StepPick) && matched_q;

  ovf_gate_assoc #(
    .Cfg (Cfg)
  ) u_assoc (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .client_clear_i     (client_clear_i),
    .assoc_start_i      (assoc_start_i),
    .client_i           (step_q.client),
    .slot_i             (step_q.slot),
    .round_i            (step_q.round),
    .rd_en_i            (det_rd),
    .rd_addr_i          (det_addr[DetAddrBits-1:0]),
    .wr_en_i            (best_wr),
    .wr_addr_i          (wr_index),
    .wr_data_i          (best_wr_data),
    .best_o             (best_rdata),
    .ret_addr_i         (ret_index),
    .ret_matched_o      (ret_matched),
    .ret_fresh_o        (ret_fresh),
    .check_addr_i       (check_entry.addr[DetAddrBits-1:0]),
    .check_matched_o    (check_matched),
    .check_fresh_o      (check_fresh),
    .near_addr_i        (near_det_q[DetAddrBits-1:0]),
    .near_dist_i        (near_dist_q),
    .near_fresh_o       (near_fresh),
    .near_barred_o      (near_barred),
    .pick_i             (pick_end),
    .bound_wr_i         (state_q == GateBound),
    .block_i            (block_q),
    .bound_dist_i       (list_q.entry[ListSize-1].distance),
    .det_stored_i       (det_stored_i),
    .birth_cursor_i     (birth_cursor_i),
    .birth_next_valid_o (birth_next_valid_o),
    .birth_next_o       (birth_next_o)
  );

  assign pick_match = near_ok && near_fresh
                    && (best_rdata.round == step_q.round) && (best_rdata.slot == step_q.slot)
                    && !near_barred;

  // A list entry is reported as a scan would report it
  logic report_improves;

  assign report_improves = !(check_fresh && best_rdata.round == step_q.round)
                         || f32_lt(check_entry.distance, best_rdata.distance)
                         || (!f32_lt(best_rdata.distance, check_entry.distance)
                             && step_q.slot < best_rdata.slot);

  // BLOCK SPAN
  logic [BlockBits-1:0] span_first_block;
  logic [BlockBits-1:0] span_last_block;

  assign span_first_block = span_q.first[BlockBits-1:0];
  assign span_last_block  = span_q.last[BlockBits-1:0];

  // Blocks stay below Blocks, so these bits are zero in small builds
  if (BlockBits < BlockWidth) begin : g_upper_block
    logic [2*(BlockWidth-BlockBits)-1:0] unused_block;

    assign unused_block = {span_q.first[BlockWidth-1:BlockBits], span_q.last[BlockWidth-1:BlockBits]};
  end

  // TRACK PORT
  ovf_gate_port u_port (
    .state_i        (state_q),
    .client_i       (step_q.client),
    .slot_i         (step_q.slot),
    .kind_i         (step_q.kind),
    .reads_issued_i (reads_issued_q),
    .reads_total_i  (reads_total),
    .walk_i         (walk_q),
    .cursor_i       (cursor_q),
    .near_det_i     (near_det_q),
    .near_dist_i    (near_dist_q),
    .list_i         (list_q),
    .span_i         (span_q),
    .det_index_i    (det_q.index),
    .valid_o        (trk_valid_o),
    .req_o          (trk_req_o)
  );

  // STEP SEQUENCE
  assign scan_start = state_q == GateStart;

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
      near_det_q     <= NoDetection;
      near_dist_q    <= F32PosInf;
      list_q         <= '0;
      span_q         <= '0;
      walk_q         <= 1'b0;
      check_q        <= '0;
      block_q        <= '0;
      det_q          <= '0;
      matched_q      <= 1'b0;
      timer_q        <= '0;
      rsp_q          <= '0;
      done_q         <= 1'b0;
      birth_det_q    <= '0;
    end else begin
      done_q <= 1'b0;

      // Read data comes back in issue order
      if (trk_rvalid_i && state_q == GateRead) begin
        reads_back_q <= reads_back_q + 1'b1;
        case (gate_read_row(step_q.kind, reads_back_q))
          RowPredict: begin
            h_q <= {trk_rdata_i[2*WordWidth+:WordWidth], trk_rdata_i[WordWidth+:WordWidth],
                    trk_rdata_i[0+:WordWidth]};
          end
          RowWindow: begin
            lo_q     <= trk_rdata_i[0+:WordWidth];
            hi_q     <= trk_rdata_i[WordWidth+:WordWidth];
            cursor_q <= trk_rdata_i[3*WordWidth+:DetWidth];
          end
          RowAddr: begin
            for (int e = 0; e < HeadEntries; e++) begin
              list_q.entry[e].addr <= trk_rdata_i[3*WordWidth+DetWidth*e+:DetWidth];
            end
            list_q.more <= trk_rdata_i[3*WordWidth+MoreBit];
          end
          RowList: begin
            for (int e = HeadEntries - 1; e < ListSize; e++) begin
              list_q.entry[e].distance <= trk_rdata_i[WordWidth*(e-HeadEntries+1)+:WordWidth];
            end
            for (int e = HeadEntries; e < ListSize; e++) begin
              list_q.entry[e].addr <= trk_rdata_i[3*WordWidth+DetWidth*(e-HeadEntries)+:DetWidth];
            end
            span_q <= trk_rdata_i[3*WordWidth+SpanLsb+:$bits(ovf_span_t)];
          end
          default: begin
            near_det_q    <= trk_rdata_i[0+:WordWidth];
            near_dist_q   <= trk_rdata_i[WordWidth+:WordWidth];
            list_q.entry[0].distance <= trk_rdata_i[2*WordWidth+:WordWidth];
            list_q.entry[1].distance <= trk_rdata_i[3*WordWidth+:WordWidth];
          end
        endcase
      end

      case (state_q)
        GateIdle: begin
          if (step_start_i && takes_part) begin
            step_q         <= step_i;
            reads_issued_q <= '0;
            reads_back_q   <= '0;
            rsp_q          <= '0;
            matched_q      <= 1'b0;
            state_q        <= (step_i.kind == StepBirth) ? GateDetRead : GateRead;
          end
        end

        GateRead: begin
          if (trk_valid_o && trk_ready_i) begin
            reads_issued_q <= reads_issued_q + 1'b1;
          end
          if (reads_back_q == reads_total) begin
            check_q      <= '0;
            walk_q       <= 1'b0;
            list_q.count <= near_list_count(list_q);
            if (step_q.kind != StepGate) begin
              state_q <= GateDetRead;
            end else if (step_q.first && list_valid[slot]) begin
              state_q <= GateListCheck;
            end else begin
              state_q <= GateStart;
            end
          end
        end

        // Later rounds take the first unmatched list entry without engine
        // work. An exhausted list that overflowed rescans the window, one
        // that did not has no candidate left.
        GateListCheck: begin
          if (check_q < list_q.count && !check_matched) begin
            near_det_q  <= 32'(check_entry.addr);
            near_dist_q <= check_entry.distance;
            walk_q      <= 1'b1;
            rsp_q.hit   <= 1'b1;
            state_q     <= GateReportRead;
          end else if (!check_last) begin
            check_q <= check_q + 1'b1;
          end else if (list_q.more) begin
            state_q <= GateStart;
          end else begin
            near_det_q  <= NoDetection;
            near_dist_q <= F32PosInf;
            state_q     <= GateWriteNear;
          end
        end

        // Matched entries are skipped, the others read their best pair
        GateReportRead: begin
          if (!check_matched) begin
            state_q <= GateReportCheck;
          end else if (!check_last) begin
            check_q <= check_q + 1'b1;
          end else begin
            block_q <= span_first_block;
            state_q <= (list_q.more && span_q.valid) ? GateBound : GateWriteNear;
          end
        end

        GateReportCheck: begin
          if (report_improves) begin
            state_q <= GateReportWrite;
          end else if (!check_last) begin
            check_q <= check_q + 1'b1;
            state_q <= GateReportRead;
          end else begin
            block_q <= span_first_block;
            state_q <= (list_q.more && span_q.valid) ? GateBound : GateWriteNear;
          end
        end

        GateReportWrite: begin
          if (!check_last) begin
            check_q <= check_q + 1'b1;
            state_q <= GateReportRead;
          end else begin
            block_q <= span_first_block;
            state_q <= (list_q.more && span_q.valid) ? GateBound : GateWriteNear;
          end
        end

        GateBound: begin
          if (block_q == span_last_block) begin
            state_q <= GateWriteNear;
          end else begin
            block_q <= block_q + 1'b1;
          end
        end

        GateStart: begin
          state_q <= GateScan;
        end

        GateScan: begin
          if (scan_done) begin
            rsp_q.more  <= scan_more;
            rsp_q.hit   <= scan_hit;
            cursor_q    <= scan_cursor;
            near_det_q  <= scan_near_det;
            near_dist_q <= scan_near_dist;
            list_q      <= scan_list;
            span_q      <= scan_span;
            state_q     <= scan_more ? GateWriteCursor : GateWriteNear;
          end
        end

        GateWriteCursor: begin
          if (trk_ready_i) begin
            state_q <= GateWriteNear;
          end
        end

        GateWriteNear: begin
          if (trk_ready_i) begin
            state_q <= walk_q ? GateDone : GateWriteAddr;
          end
        end

        GateWriteAddr: begin
          if (trk_ready_i) begin
            state_q <= GateWriteList;
          end
        end

        GateWriteList: begin
          if (trk_ready_i) begin
            state_q <= GateDone;
          end
        end

        GateDetRead: begin
          state_q <= GateDetWait;
        end

        GateDetWait: begin
          det_q <= det_rd_data_i[client];
          case (step_q.kind)
            StepBirth: begin
              birth_det_q     <= det_rd_data_i[client];
              rsp_q.det_index <= 32'(det_rd_data_i[client].index);
              state_q         <= GateDone;
            end
            StepPick: begin
              matched_q     <= pick_match;
              rsp_q.matched <= pick_match;
              state_q       <= pick_match ? GateWriteMatch : GateDone;
            end
            default: begin
              state_q <= GateResidual;
            end
          endcase
        end

        GateWriteMatch: begin
          if (trk_ready_i) begin
            state_q <= GateDone;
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
            rsp_q.distance  <= near_dist_q;
            state_q         <= GateDone;
          end
        end

        default: begin
          done_q  <= 1'b1;
          state_q <= GateIdle;
        end
      endcase
    end
  end

  assign gate_done_o = done_q;
  assign gate_rsp_o  = rsp_q;
  assign birth_det_o = birth_det_q;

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
  logic scan_end;

  assign scan_end = (state_q == GateDone) && (step_q.kind == StepGate) && !walk_q;

  ovf_gate_slots #(
    .Cfg (Cfg)
  ) u_slots (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .partition_i    (partition_i),
    .client_clear_i (client_clear_i),
    .assoc_start_i  (assoc_start_i),
    .predict_end_i  (step_done_i && (step_i.kind == StepPredict)),
    .predict_slot_i (step_i.slot),
    .npd_i          (step_rsp_i.npd),
    .below_rmin_i   (step_rsp_i.below_rmin),
    .slot_i         (step_q.slot),
    .gate_end_i     (gate_end),
    .hit_i          (rsp_q.hit),
    .pick_end_i     (pick_end),
    .scan_end_i     (scan_end),
    .list_valid_o   (list_valid),
    .live_o         (slot_live_o),
    .matched_o      (slot_matched_o),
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
  a_batch_held: assert property (batch_valid_o && !batch_ack_i |=> batch_valid_o);
  a_dist_in_gate_step: assert property (dist_valid_i |-> state_q == GateScan);
  a_write_in_buffer: assert property (scan_wr_en |-> 32'(scan_wr_addr) < Detections);
  a_client_in_range: assert property (state_q != GateIdle |-> 32'(step_q.client) < Clients);
  a_slot_in_range: assert property (state_q != GateIdle |-> 32'(step_q.slot) < Tracks);
  a_list_check_gate: assert property (state_q == GateListCheck |-> step_q.kind == StepGate && step_q.first);
  a_walk_has_near: assert property (walk_q && state_q == GateWriteNear |-> near_det_q != NoDetection);
  a_walk_no_scan: assert property (walk_q |-> state_q != GateStart && state_q != GateScan);
  a_report_in_list: assert property (state_q == GateReportRead |-> check_q < list_q.count);
  a_bound_in_span: assert property (state_q == GateBound |-> span_q.valid && list_q.more
                                    && block_q >= span_first_block && block_q <= span_last_block);
  a_bound_passes: assert property (state_q == GateBound |-> f32_le(list_q.entry[ListSize-1].distance,
                                                                frame_ctx_i[client].params.gamma));
`endif

endmodule
