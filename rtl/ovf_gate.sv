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
  localparam int unsigned BestWidth  = $bits(ovf_best_t);
  localparam int unsigned WordWidth  = 32;

  // Scratch rows read by the steps
  localparam logic [RowWidth-1:0] RowMatch   = RowWidth'(RecMatchDet / 4);
  localparam logic [RowWidth-1:0] RowPredict = RowWidth'(RecRHat / 4);
  localparam logic [RowWidth-1:0] RowWindow  = RowWidth'(RecWinLo / 4);
  localparam logic [RowWidth-1:0] RowNear    = RowWidth'(RecNearDet / 4);
  localparam logic [RowWidth-1:0] RowAddr    = RowWidth'(RecListAddr / 4);
  localparam logic [RowWidth-1:0] RowList    = RowWidth'(RecListFar / 4);
  localparam logic [3:0] MaskCursor = 4'b1000;
  localparam logic [3:0] MaskNear   = 4'b0011;
  localparam logic [3:0] MaskAddr   = 4'b1000;
  localparam logic [3:0] MaskAll    = 4'b1111;
  localparam logic [3:0] MaskMatch  = 4'b1100;
  localparam int unsigned ReadCountWidth = 3;

  // Near list layout in the free scratch words, which fixes the list at five
  // entries. Distances 0 and 1 sit beside the nearest in row 13, addresses 0
  // to 2 and the overflow flag in word 59, distances 2 to 4 in words 60 to 62,
  // addresses 3 and 4 and the window blocks in word 63.
  localparam int unsigned HeadEntries = 3;
  localparam int unsigned MoreBit     = HeadEntries * DetWidth;
  localparam int unsigned SpanLsb     = (ListSize - HeadEntries) * DetWidth;
  localparam int unsigned Blocks     = Detections / FenceStride;
  localparam int unsigned BlockShift = $clog2(FenceStride);
  localparam int unsigned BlockBits  = $clog2(Blocks);

  typedef enum logic [4:0] {
    GateIdle,
    GateRead,
    GateListCheck,
    GateReportRead,
    GateReportCheck,
    GateReportWrite,
    GateBound,
    GateStart,
    GateScan,
    GateWriteCursor,
    GateWriteNear,
    GateWriteAddr,
    GateWriteList,
    GateDetRead,
    GateDetWait,
    GateWriteMatch,
    GateResidual,
    GateResWait,
    GateBatch,
    GateDone
  } gate_state_e;

  // STEP CONTROL
  gate_state_e            state_q;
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

  function automatic logic [RowWidth-1:0] read_row(ovf_step_e kind,
                                                   logic [ReadCountWidth-1:0] index);
    logic [RowWidth-1:0] row;
    if (kind == StepPick) begin
      row = RowNear;
    end else if (index == '0) begin
      row = RowPredict;
    end else if (kind == StepUpdate) begin
      row = RowNear;
    end else begin
      case (index)
        ReadCountWidth'(1): row = RowWindow;
        ReadCountWidth'(2): row = RowNear;
        ReadCountWidth'(3): row = RowAddr;
        default:            row = RowList;
      endcase
    end
    return row;
  endfunction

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

  // DETECTION FLAGS
  logic [Detections-1:0] det_matched_q [Clients];
  logic [Detections-1:0] det_fresh_q   [Clients];

  logic [DetAddrBits-1:0] ret_index;
  logic [DetAddrBits-1:0] wr_index;

  assign ret_index   = scan_ret_addr[DetAddrBits-1:0];
  assign ret_matched = det_matched_q[client][ret_index];
  assign ret_fresh   = det_fresh_q[client][ret_index];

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
  logic                   check_last;
  logic [Tracks-1:0]      list_valid_q;   // the slot scanned its window in this association

  assign check_entry   = list_q.entry[check_q];
  assign check_matched = det_matched_q[client][check_entry.addr[DetAddrBits-1:0]];
  assign check_last    = !(check_q + 1'b1 < list_q.count);

  // DETECTION AND ASSOCIATION READS
  logic                fsm_det_rd;
  logic [DetWidth-1:0] fsm_det_addr;
  logic                det_rd;
  logic [DetWidth-1:0] det_addr;
  logic                near_ok;
  logic                pick_match;
  logic                pick_barred;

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

  logic [BestWidth-1:0] best_rdata_client [Clients];

  for (genvar c = 0; c < Clients; c++) begin : g_assoc
    logic                   ram_req;
    logic [DetAddrBits-1:0] ram_addr;

    assign ram_req  = (client == ClientBits'(c)) && (det_rd || best_wr);
    assign ram_addr = best_wr ? wr_index : det_addr[DetAddrBits-1:0];

    ovf_sram_1p #(
      .Depth (Detections),
      .Width (BestWidth)
    ) u_best (
      .clk_i   (clk_i),
      .req_i   (ram_req),
      .we_i    (best_wr),
      .addr_i  (ram_addr),
      .wdata_i (best_wr_data),
      .wmask_i ('1),
      .rdata_o (best_rdata_client[c])
    );
  end

  assign best_rdata = ovf_best_t'(best_rdata_client[client]);
  assign pick_match = near_ok && det_fresh_q[client][near_det_q[DetAddrBits-1:0]]
                    && (best_rdata.round == step_q.round) && (best_rdata.slot == step_q.slot)
                    && !pick_barred;

  // A list entry is reported as a scan would report it
  logic report_improves;
  logic report_fresh;

  assign report_fresh    = det_fresh_q[client][check_entry.addr[DetAddrBits-1:0]]
                         && (best_rdata.round == step_q.round);
  assign report_improves = !report_fresh || f32_lt(check_entry.distance, best_rdata.distance)
                         || (!f32_lt(best_rdata.distance, check_entry.distance)
                             && step_q.slot < best_rdata.slot);

  // BLOCK BOUNDS
  // A list that overflowed leaves the pairs past its last entry unreported.
  // They are no smaller than that entry, so the list step records the last
  // distance and its slot on every 32-entry block its window touches, and a
  // PICK whose pair is larger than the bound of its detection's block waits
  // for a later round. The smallest remaining pair is never barred, so every
  // round still matches at least one pair.
  ovf_best_t            bound_q       [Clients][Blocks];
  logic [Blocks-1:0]    bound_valid_q [Clients];
  ovf_best_t            bound_key;
  ovf_best_t            bound_old;
  logic                 bound_improves;
  ovf_best_t            pick_bound;
  logic [BlockBits-1:0] pick_block;
  logic [BlockBits-1:0] span_first_block;
  logic [BlockBits-1:0] span_last_block;

  assign bound_key = '{distance: list_q.entry[ListSize-1].distance, slot: step_q.slot,
                       round: step_q.round};
  assign bound_old = bound_q[client][block_q];
  assign bound_improves = !(bound_valid_q[client][block_q] && bound_old.round == step_q.round)
                        || f32_lt(bound_key.distance, bound_old.distance)
                        || (!f32_lt(bound_old.distance, bound_key.distance)
                            && bound_key.slot < bound_old.slot);

  assign span_first_block = span_q.first[BlockBits-1:0];
  assign span_last_block  = span_q.last[BlockBits-1:0];

  // Blocks stay below Blocks, so these bits are zero in small builds
  if (BlockBits < BlockWidth) begin : g_upper_block
    logic [2*(BlockWidth-BlockBits)-1:0] unused_block;

    assign unused_block = {span_q.first[BlockWidth-1:BlockBits], span_q.last[BlockWidth-1:BlockBits]};
  end
  assign pick_block       = near_det_q[DetAddrBits-1:BlockShift];
  assign pick_bound       = bound_q[client][pick_block];
  assign pick_barred      = bound_valid_q[client][pick_block] && (pick_bound.round == step_q.round)
                          && (f32_lt(pick_bound.distance, near_dist_q)
                              || (!f32_lt(near_dist_q, pick_bound.distance)
                                  && pick_bound.slot < step_q.slot));

  for (genvar c = 0; c < Clients; c++) begin : g_bound
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bound_q[c]       <= '{default: '0};
        bound_valid_q[c] <= '0;
      end else if (assoc_start_i[c] || client_clear_i[c]) begin
        bound_valid_q[c] <= '0;
      end else if (state_q == GateBound && client == ClientBits'(c) && bound_improves) begin
        bound_q[c][block_q]       <= bound_key;
        bound_valid_q[c][block_q] <= 1'b1;
      end
    end
  end

  // TRACK PORT
  always_comb begin
    trk_valid_o = 1'b0;
    trk_req_o   = '{
      client:    step_q.client,
      slot:      step_q.slot,
      row:       read_row(step_q.kind, reads_issued_q),
      write:     1'b0,
      word_mask: '0,
      wdata:     '0
    };
    case (state_q)
      GateRead: begin
        trk_valid_o = reads_issued_q < reads_total;
      end
      GateWriteCursor: begin
        trk_valid_o                 = 1'b1;
        trk_req_o.row               = RowWindow;
        trk_req_o.write             = 1'b1;
        trk_req_o.word_mask         = MaskCursor;
        trk_req_o.wdata[3*WordWidth+:WordWidth] = 32'(cursor_q);
      end
      GateWriteNear: begin
        trk_valid_o                 = 1'b1;
        trk_req_o.row               = RowNear;
        trk_req_o.write             = 1'b1;
        trk_req_o.word_mask         = walk_q ? MaskNear : MaskAll;
        trk_req_o.wdata[0+:WordWidth]           = near_det_q;
        trk_req_o.wdata[WordWidth+:WordWidth]   = near_dist_q;
        trk_req_o.wdata[2*WordWidth+:WordWidth] = list_q.entry[0].distance;
        trk_req_o.wdata[3*WordWidth+:WordWidth] = list_q.entry[1].distance;
      end
      GateWriteAddr: begin
        trk_valid_o                 = 1'b1;
        trk_req_o.row               = RowAddr;
        trk_req_o.write             = 1'b1;
        trk_req_o.word_mask         = MaskAddr;
        for (int e = 0; e < HeadEntries; e++) begin
          trk_req_o.wdata[3*WordWidth+DetWidth*e+:DetWidth] = list_q.entry[e].addr;
        end
        trk_req_o.wdata[3*WordWidth+MoreBit] = list_q.more;
      end
      GateWriteList: begin
        trk_valid_o                 = 1'b1;
        trk_req_o.row               = RowList;
        trk_req_o.write             = 1'b1;
        trk_req_o.word_mask         = MaskAll;
        for (int e = HeadEntries - 1; e < ListSize; e++) begin
          trk_req_o.wdata[WordWidth*(e-HeadEntries+1)+:WordWidth] = list_q.entry[e].distance;
        end
        for (int e = HeadEntries; e < ListSize; e++) begin
          trk_req_o.wdata[3*WordWidth+DetWidth*(e-HeadEntries)+:DetWidth] = list_q.entry[e].addr;
        end
        trk_req_o.wdata[3*WordWidth+SpanLsb+:$bits(ovf_span_t)] = span_q;
      end
      GateWriteMatch: begin
        trk_valid_o                 = 1'b1;
        trk_req_o.row               = RowMatch;
        trk_req_o.write             = 1'b1;
        trk_req_o.word_mask         = MaskMatch;
        trk_req_o.wdata[2*WordWidth+:WordWidth] = 32'(det_q.index);
        trk_req_o.wdata[3*WordWidth+:WordWidth] = near_dist_q;
      end
      default: ;
    endcase
  end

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
        case (read_row(step_q.kind, reads_back_q))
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
            end else if (step_q.first && list_valid_q[slot]) begin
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

  // DETECTION FLAG UPDATES
  logic gate_end;
  logic pick_end;

  assign gate_end = (state_q == GateDone) && (step_q.kind == StepGate) && !rsp_q.more;
  assign pick_end = (state_q == GateDone) && (step_q.kind == StepPick) && matched_q;

  for (genvar c = 0; c < Clients; c++) begin : g_det_flags
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        det_matched_q[c] <= '0;
        det_fresh_q[c]   <= '0;
      end else if (assoc_start_i[c] || client_clear_i[c]) begin
        det_matched_q[c] <= '0;
        det_fresh_q[c]   <= '0;
      end else if (client == ClientBits'(c)) begin
        if (best_wr) begin
          det_fresh_q[c][wr_index] <= 1'b1;
        end
        if (pick_end) begin
          det_matched_q[c][near_det_q[DetAddrBits-1:0]] <= 1'b1;
        end
      end
    end
  end

  // SLOT FLAGS
  logic [Tracks-1:0] live_q;
  logic [Tracks-1:0] matched_slot_q;
  logic [Tracks-1:0] npd_q;
  logic [Tracks-1:0] below_q;
  logic [Tracks-1:0] part_mask [Clients];
  logic [Tracks-1:0] clear_mask;
  logic [Tracks-1:0] assoc_mask;

  // Slots from first to last, built from two thermometer codes
  for (genvar c = 0; c < Clients; c++) begin : g_part_mask
    logic [Tracks:0] from_first;
    logic [Tracks:0] to_last;

    assign from_first   = ~((Tracks + 1)'(1) << partition_i[c].first) + 1'b1;
    assign to_last      = ((Tracks + 1)'(2) << partition_i[c].last) - 1'b1;
    assign part_mask[c] = Tracks'(from_first & to_last);
  end

  always_comb begin
    clear_mask = '0;
    assoc_mask = '0;
    for (int c = 0; c < Clients; c++) begin
      if (client_clear_i[c]) begin
        clear_mask |= part_mask[c];
      end
      if (assoc_start_i[c]) begin
        assoc_mask |= part_mask[c];
      end
    end
  end

  logic                 predict_end;
  logic [SlotBits-1:0]  predict_slot;

  assign predict_end  = step_done_i && (step_i.kind == StepPredict);
  assign predict_slot = step_i.slot[SlotBits-1:0];

  logic [Tracks-1:0] live_next;
  logic [Tracks-1:0] matched_next;

  always_comb begin
    live_next    = live_q;
    matched_next = matched_slot_q & ~assoc_mask;
    if (predict_end) begin
      live_next[predict_slot]    = !step_rsp_i.npd && !step_rsp_i.below_rmin;
      matched_next[predict_slot] = 1'b0;
    end
    if (gate_end) begin
      live_next[slot] = rsp_q.hit;
    end
    if (pick_end) begin
      live_next[slot]    = 1'b0;
      matched_next[slot] = 1'b1;
    end
    live_next    &= ~clear_mask;
    matched_next &= ~clear_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q         <= '0;
      matched_slot_q <= '0;
      npd_q          <= '0;
      below_q        <= '0;
    end else begin
      live_q         <= live_next;
      matched_slot_q <= matched_next;
      if (predict_end) begin
        npd_q[predict_slot]   <= step_rsp_i.npd;
        below_q[predict_slot] <= step_rsp_i.below_rmin;
      end
      if (clear_mask != '0) begin
        npd_q   <= npd_q & ~clear_mask;
        below_q <= below_q & ~clear_mask;
      end
    end
  end

  // A list holds the K nearest once a scan of this association has ended
  logic scan_end;

  assign scan_end = (state_q == GateDone) && (step_q.kind == StepGate) && !walk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q <= '0;
    end else begin
      for (int s = 0; s < Tracks; s++) begin
        if ((predict_end && predict_slot == SlotBits'(s)) || assoc_mask[s] || clear_mask[s]) begin
          list_valid_q[s] <= 1'b0;
        end else if (scan_end && slot == SlotBits'(s)) begin
          list_valid_q[s] <= 1'b1;
        end
      end
    end
  end

  assign slot_live_o       = live_q;
  assign slot_matched_o    = matched_slot_q;
  assign slot_npd_o        = npd_q;
  assign slot_below_rmin_o = below_q;

  // BIRTH CANDIDATES
  for (genvar c = 0; c < Clients; c++) begin : g_birth
    ovf_gate_birth #(
      .Cfg (Cfg)
    ) u_birth (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .matched_i (det_matched_q[c]),
      .stored_i  (det_stored_i[c]),
      .cursor_i  (birth_cursor_i[c]),
      .valid_o   (birth_next_valid_o[c]),
      .next_o    (birth_next_o[c])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_start_when_idle: assert property (step_start_i && takes_part |-> state_q == GateIdle);
  a_rvalid_expected: assert property (trk_rvalid_i |-> state_q == GateRead && reads_back_q < reads_issued_q);
  a_no_det_read_and_write: assert property (!(best_wr && det_rd));
  a_one_det_reader: assert property (!(scan_rd_en && fsm_det_rd));
  a_batch_held: assert property (batch_valid_o && !batch_ack_i |=> batch_valid_o);
  a_pick_det_unmatched: assert property (state_q == GateDetWait && step_q.kind == StepPick && pick_match
                                         |-> !det_matched_q[client][near_det_q[DetAddrBits-1:0]]);
  a_matched_one_to_one: assert property (pick_end |-> !matched_slot_q[slot]);
  a_live_not_flagged: assert property ((live_q & (npd_q | below_q)) == '0);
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
  a_bound_passes: assert property (state_q == GateBound |-> f32_le(bound_key.distance,
                                                                frame_ctx_i[client].params.gamma));
`endif

endmodule
