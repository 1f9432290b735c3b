// Matrix engine: eight FMA lanes, broadcast bus and step control.
module ovf_mx_engine
  import ovf_pkg::*;
#(
    parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
    input  logic                                clk_i,
    // Assertions disable on the reset, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Steps from the scheduler
    input  logic                                step_valid_i,
    input  ovf_step_req_t                       step_req_i,
    output logic                                step_ready_o,
    output logic                                step_done_o,
    output ovf_step_rsp_t                       step_rsp_o,
    output logic                                step_start_o,
    output ovf_step_req_t                       step_o,
    input  ovf_frame_ctx_t                      frame_ctx_i  [Cfg.Clients],
    // Track record port
    output logic                                trk_valid_o,
    output ovf_trk_req_t                        trk_req_o,
    input  logic                                trk_ready_i,
    input  logic                                trk_rvalid_i,
    input  logic            [TrackRowWidth-1:0] trk_rdata_i,
    // Finish phase
    output logic                                fin_valid_o,
    output ovf_finish_req_t                     fin_req_o,
    input  logic                                fin_done_i,
    // Only the deletion is reported back to the scheduler
    /* verilator lint_off UNUSEDSIGNAL */
    input  ovf_finish_rsp_t                     fin_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Measurement unit
    output logic                                meas_valid_o,
    output ovf_meas_req_t                       meas_req_o,
    input  logic                                meas_ready_i,
    input  logic                                meas_done_i,
    input  ovf_meas_rsp_t                       meas_rsp_i,
    // Gate unit
    input  logic                                res_valid_i,
    input  ovf_residual_t                       res_i,
    input  logic                                batch_valid_i,
    // Lanes outside the mask compute values nobody reads
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [     NumLanes-1:0] batch_mask_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                batch_last_i,
    output logic                                batch_ack_o,
    output logic                                dist_valid_o,
    output f32_t                                dist_o       [   NumLanes],
    input  logic                                gate_done_i,
    input  ovf_gate_rsp_t                       gate_rsp_i,
    input  ovf_det_t                            birth_det_i
);

  localparam int unsigned Clients = Cfg.Clients;
  localparam int unsigned ClientIndexWidth = (Clients > 1) ? $clog2(Clients) : 1;
  // Registers each lane's microcode uses, checked by the assembler. Lane 6
  // only holds the state row and the gating loop.
  localparam int unsigned LaneRegs[NumLanes] = '{42, 42, 42, 42, 42, 42, 18, 44};
  localparam int unsigned RegWidth = 6;
  localparam int unsigned RowBufs = 4;
  localparam int unsigned ConstWords = 32;
  localparam int unsigned DistDelay = FmaLatency + 1;  // issue to writeback
  localparam int unsigned RowWords = TrackRowWidth / 32;

  // BUS SOURCES
  localparam logic [2:0] BusLane = 3'd1;
  localparam logic [2:0] BusConst = 3'd2;
  localparam logic [2:0] BusCtx = 3'd3;
  localparam logic [2:0] BusMeas = 3'd4;
  localparam logic [2:0] BusBirth = 3'd5;
  localparam logic [2:0] BusImm = 3'd6;
  localparam logic [2:0] BusBuf = 3'd7;

  // FRAME CONTEXT WORDS
  typedef enum logic [4:0] {
    CtxDt,
    CtxCos,
    CtxSin,
    CtxTx,
    CtxTy,
    CtxEx,
    CtxEy,
    CtxQ,
    CtxGamma,
    CtxVarRange,
    CtxVarAzimuth,
    CtxVarDoppler,
    CtxP0Pos,
    CtxP0Vel,
    CtxP0Acc,
    CtxRMin,
    CtxFlags
  } ctx_word_e;

  // STEP STATE
  logic                                   busy_q;
  logic                                   start_q;
  ovf_step_req_t                          step_q;
  logic            [  StepCycleWidth-1:0] cycles_q;
  logic                                   accept;
  logic            [ClientIndexWidth-1:0] client;
  logic                                   step_end;

  // SEQUENCER OUTPUTS
  logic                                   issue;
  logic                                   seq_trk_valid;
  logic                                   seq_meas_valid;
  logic            [        NumLanes-1:0] lanes;
  logic            [        RegWidth-1:0] ra;
  logic            [        RegWidth-1:0] rb;
  logic                                   rel;
  logic            [                 2:0] a_sel;
  logic            [                 2:0] b_sel;
  logic            [                 2:0] c_sel;
  logic            [                 1:0] latch_word;
  logic                                   latch_direct;
  logic                                   negate_product;
  logic                                   negate_addend;
  logic            [        RegWidth-1:0] wd;
  logic                                   alt_dest;
  logic            [       LaneWidth-1:0] alt_lane;
  logic                                   dist_issue;
  logic            [                 2:0] bus_src;
  // Bit 5 only indexes a lane register, which the lanes take from their own
  // copy of the index
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [                 8:0] bus_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   bus_addr_load;
  logic            [        RegWidth-1:0] bus_addr_next;
  f32_t                                   imm;
  logic                                   meas_capture;
  logic            [                 1:0] meas_operand;
  logic                                   meas_forward;
  f32_t                                   birth_word;
  ovf_meas_func_e                         meas_func;
  logic                                   const_write;
  logic            [                 4:0] const_idx;
  logic                                   buf_capture;
  logic                                   buf_clear;
  logic                                   buf_load;
  logic            [                 1:0] buf_sel;
  logic            [                 1:0] buf_word;
  logic                                   trk_write;
  logic            [        RowWidth-1:0] trk_row;
  logic            [                 1:0] trk_buf;
  logic            [                 3:0] trk_mask;
  logic                                   fin;
  logic                                   fin_hit;
  logic                                   seq_idle;

  // DATAPATH STATE
  f32_t                                   const_q        [         Clients] [ConstWords];
  logic            [   TrackRowWidth-1:0] buf_q          [         RowBufs];
  logic            [         RowBufs-1:0] buf_busy_q;
  logic            [                 1:0] read_tag_q     [TrackReadLatency];
  logic            [TrackReadLatency-1:0] read_valid_q;
  f32_t            [    MeasOperands-1:0] operand_q;
  logic                                   meas_busy_q;
  ovf_meas_func_e                         meas_func_q;
  logic                                   npd_q;
  logic                                   below_q;
  logic                                   gate_done_q;
  ovf_gate_rsp_t                          gate_rsp_q;
  logic                                   fin_busy_q;
  logic                                   fin_deleted_q;
  ovf_finish_req_t                        fin_req_d;
  ovf_finish_req_t                        fin_req_q;
  logic            [       DistDelay-1:0] dist_pipe_q;
  f32_t                                   bus;
  f32_t                                   lane_bus_data  [        NumLanes];
  f32_t                                   ctx_word;
  logic            [        NumLanes-1:0] wb_valid;
  ovf_frame_ctx_t                         ctx;
  logic                                   res_open;
  logic                                   res_set;
  logic                                   open_set_q;
  logic                                   take_set_q;

  // Builds with fewer clients index their arrays with fewer bits
  assign client       = ClientIndexWidth'(step_q.client);
  assign ctx          = frame_ctx_i[client];

  // STEP ACCEPT AND END
  assign step_ready_o = !busy_q;
  assign accept       = step_valid_i && !busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      start_q  <= 1'b0;
      step_q   <= '0;
      cycles_q <= '0;
    end else begin
      start_q <= accept;
      if (accept) begin
        busy_q   <= 1'b1;
        step_q   <= step_req_i;
        cycles_q <= StepCycleWidth'(1);
      end else begin
        if (step_end) begin
          busy_q <= 1'b0;
        end
        if (busy_q && !start_q && cycles_q != '1) begin
          cycles_q <= cycles_q + StepCycleWidth'(1);
        end
      end
    end
  end

  assign step_start_o = start_q;
  assign step_o       = step_q;
  assign step_done_o  = step_end;

  always_comb begin
    step_rsp_o             = '0;
    step_rsp_o.cycles      = cycles_q;
    step_rsp_o.npd         = npd_q;
    step_rsp_o.below_rmin  = below_q;
    step_rsp_o.gate_more   = gate_rsp_q.more;
    step_rsp_o.assoc_more  = gate_rsp_q.more;
    step_rsp_o.rescan      = gate_rsp_q.rescan;
    step_rsp_o.rescan_slot = gate_rsp_q.slot;
    step_rsp_o.proposals   = gate_rsp_q.proposals;
    step_rsp_o.deleted     = fin_deleted_q;
  end

  // SEQUENCER
  ovf_useq #(
      .RegWidth(RegWidth),
      .RowBufs (RowBufs)
  ) u_useq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (accept),
      .kind_i          (accept ? step_req_i.kind : step_q.kind),
      .cond_hit_i      (step_q.matched && !step_q.npd && !step_q.below_rmin),
      .batch_valid_i   (batch_valid_i),
      .batch_last_i    (batch_last_i),
      // Waits end on the registered done, which keeps gate_done_i and
      // gate_rsp_i away from every output and lane issue.
      .gate_done_i     (gate_done_q),
      .birth_ready_i   (gate_done_q),
      .meas_busy_i     (meas_busy_q),
      .fin_busy_i      (fin_busy_q),
      .buf_busy_i      (buf_busy_q),
      .trk_ready_i     (trk_ready_i),
      .meas_ready_i    (meas_ready_i),
      .issue_o         (issue),
      .end_o           (step_end),
      .trk_valid_o     (seq_trk_valid),
      .meas_valid_o    (seq_meas_valid),
      .lanes_o         (lanes),
      .ra_o            (ra),
      .rb_o            (rb),
      .rel_o           (rel),
      .a_sel_o         (a_sel),
      .b_sel_o         (b_sel),
      .c_sel_o         (c_sel),
      .latch_word_o    (latch_word),
      .latch_direct_o  (latch_direct),
      .negate_product_o(negate_product),
      .negate_addend_o (negate_addend),
      .wd_o            (wd),
      .alt_dest_o      (alt_dest),
      .alt_lane_o      (alt_lane),
      .dist_o          (dist_issue),
      .bus_src_o       (bus_src),
      .bus_idx_o       (bus_idx),
      .bus_addr_load_o (bus_addr_load),
      .bus_addr_next_o (bus_addr_next),
      .imm_o           (imm),
      .meas_capture_o  (meas_capture),
      .meas_operand_o  (meas_operand),
      .meas_forward_o  (meas_forward),
      .meas_func_o     (meas_func),
      .const_write_o   (const_write),
      .const_idx_o     (const_idx),
      .buf_capture_o   (buf_capture),
      .buf_clear_o     (buf_clear),
      .buf_load_o      (buf_load),
      .buf_sel_o       (buf_sel),
      .buf_word_o      (buf_word),
      .trk_write_o     (trk_write),
      .trk_row_o       (trk_row),
      .trk_buf_o       (trk_buf),
      .trk_mask_o      (trk_mask),
      .batch_ack_o     (batch_ack_o),
      .fin_o           (fin),
      .fin_hit_o       (fin_hit),
      .idle_o          (seq_idle)
  );

  // BROADCAST BUS
  function automatic f32_t meas_result(input logic [3:0] idx);
    return (idx < 4'(MeasResults)) ? meas_rsp_i.result[idx] : F32PosZero;
  endfunction

  always_comb begin
    unique case (bus_idx[4:0])
      CtxDt:         ctx_word = ctx.desc.dt;
      CtxCos:        ctx_word = ctx.desc.cos_psi;
      CtxSin:        ctx_word = ctx.desc.sin_psi;
      CtxTx:         ctx_word = ctx.desc.tx;
      CtxTy:         ctx_word = ctx.desc.ty;
      CtxEx:         ctx_word = ctx.desc.ex;
      CtxEy:         ctx_word = ctx.desc.ey;
      CtxQ:          ctx_word = ctx.params.q;
      CtxGamma:      ctx_word = ctx.params.gamma;
      CtxVarRange:   ctx_word = ctx.params.var_range;
      CtxVarAzimuth: ctx_word = ctx.params.var_azimuth;
      CtxVarDoppler: ctx_word = ctx.params.var_doppler;
      CtxP0Pos:      ctx_word = ctx.params.p0_pos;
      CtxP0Vel:      ctx_word = ctx.params.p0_vel;
      CtxP0Acc:      ctx_word = ctx.params.p0_acc;
      CtxRMin:       ctx_word = ctx.params.r_min;
      CtxFlags:      ctx_word = {30'd0, below_q, npd_q};
      default:       ctx_word = F32PosZero;
    endcase
  end

  always_comb begin
    unique case (bus_idx[1:0])
      2'd0:    birth_word = birth_det_i.range;
      2'd1:    birth_word = birth_det_i.azimuth;
      default: birth_word = birth_det_i.doppler;
    endcase
  end

  always_comb begin
    unique case (bus_src)
      BusLane:  bus = lane_bus_data[bus_idx[8:6]];
      BusConst: bus = const_q[client][bus_idx[4:0]];
      BusCtx:   bus = ctx_word;
      BusMeas:  bus = meas_result(bus_idx[3:0]);
      BusBirth: bus = birth_word;
      BusImm:   bus = imm;
      BusBuf:   bus = buf_q[bus_idx[3:2]][32*bus_idx[1:0]+:32];
      default:  bus = F32PosZero;
    endcase
  end

  // LANES
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    ovf_lane #(
        .Index   (l),
        .Regs    (LaneRegs[l]),
        .RegWidth(RegWidth)
    ) u_lane (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .step_start_i    (start_q),
        .issue_i         (lanes[l]),
        .ra_i            (ra),
        .rb_i            (rb),
        .rel_i           (rel),
        .a_sel_i         (a_sel),
        .b_sel_i         (b_sel),
        .c_sel_i         (c_sel),
        .latch_word_i    (latch_word),
        .latch_direct_i  (latch_direct),
        .negate_product_i(negate_product),
        .negate_addend_i (negate_addend),
        .wd_i            (wd),
        .alt_dest_i      (alt_dest && alt_lane == LaneWidth'(l)),
        .bus_i           (bus),
        .bus_addr_load_i (bus_addr_load),
        .bus_addr_next_i (bus_addr_next),
        .bus_read_i      (issue && bus_src == BusLane && bus_idx[8:6] == LaneWidth'(l)),
        .bus_data_o      (lane_bus_data[l]),
        .res_write_i     (res_valid_i && (res_i.all_lanes || res_i.lane == LaneWidth'(l))),
        .res_set_i       (res_set),
        .res_take_i      (batch_ack_o),
        .res_take_set_i  (take_set_q),
        .res_y_i         (res_i.y),
        .wb_valid_o      (wb_valid[l]),
        .wb_data_o       (dist_o[l])
    );
  end

  // RESIDUAL LATCH SETS
  // A residual for lane 0 or for all lanes starts a batch in the other set, so
  // batch k of a step fills set k mod 2 and the gate unit can fill one batch
  // ahead of the acknowledge.
  assign res_open = res_valid_i && (res_i.all_lanes || res_i.lane == '0);
  assign res_set  = res_open ? !open_set_q : open_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_set_q <= 1'b1;
      take_set_q <= 1'b0;
    end else if (accept) begin
      open_set_q <= 1'b1;
      take_set_q <= 1'b0;
    end else begin
      if (res_open) begin
        open_set_q <= !open_set_q;
      end
      if (batch_ack_o) begin
        take_set_q <= !take_set_q;
      end
    end
  end

  // DISTANCES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_pipe_q <= '0;
    end else begin
      dist_pipe_q <= {dist_pipe_q[DistDelay-2:0], dist_issue};
    end
  end

  assign dist_valid_o = dist_pipe_q[DistDelay-1];

  // CONSTANT STORE
  always_ff @(posedge clk_i) begin
    if (const_write) begin
      const_q[client][const_idx] <= bus;
    end
  end

  // TRACK PORT AND ROW BUFFERS
  always_comb begin
    trk_req_o           = '0;
    trk_req_o.client    = step_q.client;
    trk_req_o.slot      = step_q.slot;
    trk_req_o.row       = trk_row;
    trk_req_o.write     = trk_write;
    trk_req_o.word_mask = trk_write ? trk_mask : '1;
    trk_req_o.wdata     = buf_q[trk_buf];
  end

  assign trk_valid_o = seq_trk_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_busy_q   <= '0;
      read_valid_q <= '0;
      for (int unsigned s = 0; s < TrackReadLatency; s++) begin
        read_tag_q[s] <= '0;
      end
    end else begin
      read_valid_q[0] <= trk_valid_o && trk_ready_i && !trk_write;
      read_tag_q[0]   <= trk_buf;
      for (int unsigned s = 1; s < TrackReadLatency; s++) begin
        read_valid_q[s] <= read_valid_q[s-1];
        read_tag_q[s]   <= read_tag_q[s-1];
      end
      for (int unsigned b = 0; b < RowBufs; b++) begin
        if (trk_valid_o && trk_ready_i && !trk_write && trk_buf == 2'(b)) begin
          buf_busy_q[b] <= 1'b1;
        end else if (trk_rvalid_i && read_tag_q[TrackReadLatency-1] == 2'(b)) begin
          buf_busy_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (trk_rvalid_i) begin
      buf_q[read_tag_q[TrackReadLatency-1]] <= trk_rdata_i;
    end
    if (buf_clear) begin
      buf_q[buf_sel] <= '0;
    end
    if (buf_load) begin
      for (int unsigned w = 0; w < RowWords; w++) begin
        buf_q[buf_sel][32*w+:32] <= meas_result(bus_idx[3:0] + 4'(w));
      end
    end
    if (buf_capture) begin
      buf_q[buf_sel][32*buf_word+:32] <= bus;
    end
  end

  // MEASUREMENT CALLS
  always_ff @(posedge clk_i) begin
    if (meas_capture) begin
      operand_q[meas_operand] <= bus;
    end
  end

  assign meas_valid_o = seq_meas_valid;
  // A call may capture a birth word in its own cycle. Only the birth source is
  // forwarded, to keep the lane read paths away from the request.
  always_comb begin
    meas_req_o.func    = meas_func;
    meas_req_o.client  = step_q.client;
    meas_req_o.operand = operand_q;
    if (meas_forward) begin
      meas_req_o.operand[meas_operand] = birth_word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_busy_q <= 1'b0;
      meas_func_q <= MeasModel;
      npd_q       <= 1'b0;
      below_q     <= 1'b0;
    end else begin
      if (accept) begin
        npd_q   <= 1'b0;
        below_q <= 1'b0;
      end
      if (meas_valid_o && meas_ready_i) begin
        meas_busy_q <= 1'b1;
        meas_func_q <= meas_func;
      end else if (meas_done_i) begin
        meas_busy_q <= 1'b0;
        if (meas_func_q == MeasRsqrt && meas_rsp_i.flag) begin
          npd_q <= 1'b1;
        end
        if (meas_func_q == MeasModel && meas_rsp_i.flag) begin
          below_q <= 1'b1;
        end
      end
    end
  end

  // GATE UNIT AND FINISH PHASE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_done_q   <= 1'b0;
      gate_rsp_q    <= '0;
      fin_busy_q    <= 1'b0;
      fin_deleted_q <= 1'b0;
      fin_req_q     <= '0;
    end else begin
      if (accept) begin
        gate_done_q   <= 1'b0;
        gate_rsp_q    <= '0;
        fin_deleted_q <= 1'b0;
      end else if (gate_done_i) begin
        gate_done_q <= 1'b1;
        gate_rsp_q  <= gate_rsp_i;
      end
      if (fin) begin
        fin_busy_q <= 1'b1;
        fin_req_q  <= fin_req_d;
      end else if (fin_done_i) begin
        fin_busy_q    <= 1'b0;
        fin_deleted_q <= fin_rsp_i.deleted;
      end
    end
  end

  always_comb begin
    fin_req_d            = '0;
    fin_req_d.client     = step_q.client;
    fin_req_d.slot       = step_q.slot;
    fin_req_d.birth      = step_q.kind == StepBirth;
    fin_req_d.hit        = fin_hit;
    fin_req_d.npd        = step_q.npd;
    fin_req_d.below_rmin = step_q.below_rmin;
    if (step_q.kind == StepBirth) begin
      fin_req_d.det_index = 32'(birth_det_i.index);
    end else if (fin_hit) begin
      fin_req_d.det_index = gate_rsp_q.det_index;
      fin_req_d.distance  = gate_rsp_q.distance;
    end
  end

  // The request is held from its issue to the cycle of fin_done_i. It is
  // registered at the issue because the sequencer moves on at once.
  assign fin_valid_o = fin || fin_busy_q;
  assign fin_req_o   = fin_busy_q ? fin_req_q : fin_req_d;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_step_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_done_o |-> busy_q && !start_q);
  a_step_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid_i && !step_ready_o |=> step_valid_i);
  a_read_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_rvalid_i == read_valid_q[TrackReadLatency-1]);
  a_meas_one_call :
  assert property (@(posedge clk_i) disable iff (!rst_ni) meas_done_i |-> meas_busy_q);
  a_meas_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    meas_valid_o && !meas_ready_i |=> meas_valid_o && $stable(
      meas_req_o
  ));
  a_trk_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_valid_o && !trk_ready_i |=> trk_valid_o && $stable(
      trk_req_o
  ));
  a_fin_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fin_done_i |-> fin_busy_q);
  a_fin_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fin_valid_o && !fin_done_i |=> fin_valid_o && $stable(
      fin_req_o
  ));
  a_fin_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fin_done_i |=> !fin_valid_o);
  a_dist_writeback :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dist_valid_o |-> &wb_valid);
  a_gate_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gate_done_i |-> busy_q);
  a_idle_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q |-> seq_idle);
  a_no_row0_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_valid_o && trk_write |-> trk_row != '0);

  // The gate unit holds at most three acknowledged GATE batches, and every one
  // of them receives its distances before the step ends.
  logic [1:0] dist_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_owed_q <= '0;
    end else if (batch_ack_o && step_q.kind == StepGate && !dist_valid_o) begin
      dist_owed_q <= dist_owed_q + 2'd1;
    end else if (dist_valid_o && !(batch_ack_o && step_q.kind == StepGate)) begin
      dist_owed_q <= dist_owed_q - 2'd1;
    end
  end

  a_dist_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dist_valid_o |-> dist_owed_q != '0);
  a_three_batches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    batch_ack_o && step_q.kind == StepGate |-> dist_owed_q < 2'd3);
  a_dist_before_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_end |-> dist_owed_q == '0);

  // A set is refilled only after its batch was taken
  logic [1:0] set_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_full_q <= '0;
    end else if (accept) begin
      set_full_q <= '0;
    end else begin
      if (batch_ack_o) begin
        set_full_q[take_set_q] <= 1'b0;
      end
      if (res_open) begin
        set_full_q[res_set] <= 1'b1;
      end
    end
  end

  a_set_free_on_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_open |-> !set_full_q[res_set] || (batch_ack_o && take_set_q == res_set));
  a_ack_set_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) batch_ack_o |-> set_full_q[take_set_q]);
  a_buf_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_capture |-> 32'(buf_word) < RowWords);
`endif

endmodule
