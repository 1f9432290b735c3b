module tb_engine;
  import ovf_pkg::*;

  import "DPI-C" function real f32_to_real(input int unsigned bits);
  import "DPI-C" function int unsigned real_to_f32(input real value);

  localparam ovf_cfg_t Cfg = OvfDefaultCfg;
  localparam int unsigned Clients = Cfg.Clients;
  localparam int unsigned Slots = 16;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned Kinds = 6;
  // Latencies of the measurement unit as built (its own documentation)
  localparam int unsigned UnitModelLatency = 43;
  localparam int unsigned UnitRsqrtLatency = 13;
  localparam int unsigned UnitSqrtLatency = 15;
  localparam int unsigned UnitSincosLatency = 23;
  // Request to fin_done of the track manager's finish sequence with a free port
  localparam int unsigned FinishBirthLatency = 22;
  localparam int unsigned FinishUpdateLatency = 18;
  // Gate unit pacing
  localparam int unsigned GateMaxPending = 2;  // acknowledged batches without distances
  localparam int unsigned AheadMaxPending = 3;  // the same for a gate that fills ahead
  localparam int unsigned GateLead = 8;  // step start to the first residual request
  localparam int unsigned GateTail = 3;  // last distance to gate_done

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  logic                                step_valid;
  ovf_step_req_t                       step_req;
  logic                                step_ready;
  logic                                step_done;
  ovf_step_rsp_t                       step_rsp;
  logic                                step_start;
  ovf_step_req_t                       step_cur;
  ovf_frame_ctx_t                      frame_ctx   [ Clients];
  logic                                trk_valid;
  ovf_trk_req_t                        trk_req;
  logic                                trk_ready;
  logic                                trk_rvalid;
  logic            [TrackRowWidth-1:0] trk_rdata;
  logic                                fin_valid;
  ovf_finish_req_t                     fin_req;
  logic                                fin_done;
  ovf_finish_rsp_t                     fin_rsp;
  logic                                meas_valid;
  ovf_meas_req_t                       meas_req;
  logic                                meas_ready;
  logic                                meas_done;
  ovf_meas_rsp_t                       meas_rsp;
  logic                                res_valid;
  ovf_residual_t                       res;
  logic                                batch_valid;
  logic            [     NumLanes-1:0] batch_mask;
  logic                                batch_last;
  logic                                batch_ack;
  logic                                dist_valid;
  f32_t                                distance    [NumLanes];
  logic                                gate_done;
  ovf_gate_rsp_t                       gate_rsp;
  ovf_det_t                            birth_det;

  ovf_mx_engine #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .step_valid_i (step_valid),
      .step_req_i   (step_req),
      .step_ready_o (step_ready),
      .step_done_o  (step_done),
      .step_rsp_o   (step_rsp),
      .step_start_o (step_start),
      .step_o       (step_cur),
      .frame_ctx_i  (frame_ctx),
      .trk_valid_o  (trk_valid),
      .trk_req_o    (trk_req),
      .trk_ready_i  (trk_ready),
      .trk_rvalid_i (trk_rvalid),
      .trk_rdata_i  (trk_rdata),
      .fin_valid_o  (fin_valid),
      .fin_req_o    (fin_req),
      .fin_done_i   (fin_done),
      .fin_rsp_i    (fin_rsp),
      .meas_valid_o (meas_valid),
      .meas_req_o   (meas_req),
      .meas_ready_i (meas_ready),
      .meas_done_i  (meas_done),
      .meas_rsp_i   (meas_rsp),
      .res_valid_i  (res_valid),
      .res_i        (res),
      .batch_valid_i(batch_valid),
      .batch_mask_i (batch_mask),
      .batch_last_i (batch_last),
      .batch_ack_o  (batch_ack),
      .dist_valid_o (dist_valid),
      .dist_o       (distance),
      .gate_done_i  (gate_done),
      .gate_rsp_i   (gate_rsp),
      .birth_det_i  (birth_det)
  );

  // BENCH STATE
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;
  int unsigned stall_percent = 0;
  int unsigned model_latency = MaxModelLatency;
  int unsigned rsqrt_latency = MaxRsqrtLatency;
  int unsigned sqrt_latency = MaxRsqrtLatency;
  int unsigned sincos_latency = MaxSincosLatency;
  int unsigned res_delay = ResidualLatency;
  int unsigned gate_lead = GateLead;
  logic ahead = 1'b0;
  int unsigned ahead_gap = 0;  // longest pause between two residual requests
  int unsigned max_pending = GateMaxPending;
  logic [TrackRowWidth-1:0] mem[Slots][RowsPerSlot];
  int unsigned cycles_sum[string];
  int unsigned cycles_max[string];
  int unsigned cycles_count[string];
  int unsigned budget[string];
  ovf_step_rsp_t last_rsp;
  ovf_finish_req_t last_fin;
  int unsigned fin_count = 0;

  typedef struct {
    logic [NumLanes-1:0] mask;
    logic                last;
    f32_t                y[NumLanes][3];
  } batch_t;

  batch_t        batches       [$];
  real           dist_expect   [$];
  real           dist_tol      [$];
  ovf_gate_rsp_t next_gate_rsp;
  ovf_det_t      next_birth;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog: no progress after %0d cycles", Watchdog);
    end
  end

  // ISSUE TRACE
  logic trace = 1'b0;

  always @(posedge clk) begin
    if (trace && u_dut.busy_q) begin
      $display("trace %0d pc %0d issue %0d hazard %0d wait %0d", cycle, u_dut.u_useq.pc_q,
               u_dut.u_useq.issue_o, u_dut.u_useq.hazard, u_dut.u_useq.wait_cond);
    end
  end

  // TRACK MEMORY
  logic [              1:0] rd_valid_q;
  logic [TrackRowWidth-1:0] rd_data_q  [2];

  always @(posedge clk) begin
    trk_ready <= ($urandom_range(99) >= stall_percent);
    rd_valid_q[0] <= 1'b0;
    if (trk_valid && trk_ready) begin
      if (trk_req.slot >= Slots) begin
        fail($sformatf("track access to slot %0d", trk_req.slot));
      end else if (trk_req.client != step_cur.client || trk_req.slot != step_cur.slot) begin
        fail("track access outside the step's own slot");
      end else if (trk_req.write) begin
        for (int w = 0; w < RowWidth; w++) begin
          if (trk_req.word_mask[w]) begin
            mem[trk_req.slot][trk_req.row][32*w+:32] <= trk_req.wdata[32*w+:32];
          end
        end
      end else begin
        rd_valid_q[0] <= 1'b1;
        rd_data_q[0]  <= mem[trk_req.slot][trk_req.row];
      end
    end
    rd_valid_q[1] <= rd_valid_q[0];
    rd_data_q[1]  <= rd_data_q[0];
  end

  assign trk_rvalid = rd_valid_q[1];
  assign trk_rdata  = rd_data_q[1];

  // MEASUREMENT UNIT MODEL
  function automatic real r32(input f32_t value);
    return f32_to_real(value);
  endfunction

  task automatic meas_call(input ovf_meas_req_t req);
    real px, py, vx, vy, r, vr, rvx, rvy, x;
    int unsigned   latency;
    ovf_meas_rsp_t rsp;
    rsp = '0;
    x   = r32(req.operand[0]);
    unique case (req.func)
      MeasModel: begin
        px = r32(req.operand[0]);
        py = r32(req.operand[1]);
        vx = r32(req.operand[2]);
        vy = r32(req.operand[3]);
        rvx = vx - r32(frame_ctx[req.client].desc.ex);
        rvy = vy - r32(frame_ctx[req.client].desc.ey);
        r = $sqrt(px * px + py * py);
        vr = (px * rvx + py * rvy) / r;
        rsp.result[MeasOutRange]   = real_to_f32(r);
        rsp.result[MeasOutAzimuth] = real_to_f32($atan2(py, px));
        rsp.result[MeasOutDoppler] = real_to_f32(vr);
        rsp.result[MeasOutInvR]    = real_to_f32(1.0 / r);
        rsp.result[MeasOutJac0]    = real_to_f32(px / r);
        rsp.result[MeasOutJac1]    = real_to_f32(py / r);
        rsp.result[MeasOutJac2]    = real_to_f32(-py / (r * r));
        rsp.result[MeasOutJac3]    = real_to_f32(px / (r * r));
        rsp.result[MeasOutJac4]    = real_to_f32((rvx - vr * px / r) / r);
        rsp.result[MeasOutJac5]    = real_to_f32((rvy - vr * py / r) / r);
        rsp.flag = r < r32(frame_ctx[req.client].params.r_min);
        latency = model_latency;
      end
      MeasRsqrt: begin
        rsp.flag = !(x > 0.0 && x < 1.0e39);
        rsp.result[0] = rsp.flag ? F32CanonicalNan : real_to_f32(1.0 / $sqrt(x));
        latency = rsqrt_latency;
      end
      MeasSqrt: begin
        rsp.result[0] = real_to_f32($sqrt(x));
        latency = sqrt_latency;
      end
      MeasRecip: begin
        rsp.result[0] = real_to_f32(1.0 / x);
        latency = rsqrt_latency;
      end
      default: begin
        rsp.result[0] = real_to_f32($cos(x));
        rsp.result[1] = real_to_f32($sin(x));
        latency = sincos_latency;
      end
    endcase
    repeat (latency - 1) @(posedge clk);
    meas_rsp  <= rsp;
    meas_done <= 1'b1;
    @(posedge clk);
    meas_done  <= 1'b0;
    meas_ready <= 1'b1;
  endtask

  initial begin
    meas_ready = 1'b1;
    meas_done  = 1'b0;
    meas_rsp   = '0;
    forever begin
      @(posedge clk);
      if (meas_valid && meas_ready) begin
        meas_ready <= 1'b0;
        meas_call(meas_req);
      end
    end
  end

  // FINISH PHASE MODEL
  // The request must stay up and stable until fin_done and drop right after.
  int unsigned     fin_wait = 0;
  logic            fin_active = 1'b0;
  logic            fin_after = 1'b0;
  ovf_finish_req_t fin_held;

  initial begin
    fin_done = 1'b0;
    fin_rsp  = '0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (fin_after) begin
        fin_after = 1'b0;
        if (fin_valid) begin
          fail("fin_valid still high the cycle after fin_done");
        end
      end else if (fin_active) begin
        if (!fin_valid) begin
          fail("fin_valid dropped before fin_done");
        end else if (fin_req != fin_held) begin
          fail("fin_req changed before fin_done");
        end
        if (fin_done) begin
          fin_active = 1'b0;
          fin_after  = 1'b1;
          fin_done <= 1'b0;
        end else if (fin_wait == 0) begin
          fin_rsp.deleted <= 1'b0;
          fin_rsp.record  <= 1'b1;
          fin_done        <= 1'b1;
        end else begin
          fin_wait--;
        end
      end else if (fin_valid) begin
        fin_active = 1'b1;
        fin_held   = fin_req;
        fin_wait   = (fin_req.birth ? FinishBirthLatency : FinishUpdateLatency) - 2;
        last_fin   = fin_req;
        fin_count++;
      end
    end
  end

  // GATE UNIT MODEL
  // Batches are paced like the gate unit. After an acknowledge it requests one
  // residual a cycle, the residuals reach the latches after the residual
  // latency, and it holds at most two acknowledged batches without distances.
  int unsigned gate_pending = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dist_valid && step_cur.kind != StepGate) begin
        fail("distance outside a GATE step");
      end
      if (dist_valid && gate_pending == 0) begin
        fail("distance without an acknowledged batch");
      end
      if (batch_ack && step_cur.kind == StepGate) begin
        gate_pending <= gate_pending + 1 - 32'(dist_valid);
      end else if (dist_valid && gate_pending != 0) begin
        gate_pending <= gate_pending - 1;
      end
    end
  end

  task automatic offer_batch(input batch_t b, input logic all);
    repeat (res_delay) @(posedge clk);
    for (int l = 0; l < NumLanes; l++) begin
      if (b.mask[l] && (!all || l == 0)) begin
        res_valid     <= 1'b1;
        res.y[0]      <= b.y[l][0];
        res.y[1]      <= b.y[l][1];
        res.y[2]      <= b.y[l][2];
        res.lane      <= LaneWidth'(l);
        res.all_lanes <= all;
        @(posedge clk);
      end
    end
    res_valid <= 1'b0;
    while (gate_pending >= max_pending) begin
      @(posedge clk);
    end
    batch_valid <= 1'b1;
    batch_mask  <= b.mask;
    batch_last  <= b.last;
    do @(posedge clk); while (!batch_ack);
    batch_valid <= 1'b0;
  endtask

  // A gate that fills ahead requests the residuals of a batch right after those
  // of the batch before, but those of batch n only from the acknowledge of
  // batch n-2 on. Each residual reaches the latches res_delay cycles after its
  // request, and a batch is presented once its residuals are in. Random pauses
  // between requests move the residuals of the next batch around the
  // acknowledge of the current one.
  typedef struct {
    int unsigned         at;
    logic [LaneWidth-1:0] lane;
    f32_t                y[3];
  } res_write_t;

  res_write_t res_writes[$];
  logic       res_driven = 1'b0;

  always @(posedge clk) begin
    res_driven <= 1'b0;
    if (res_writes.size() != 0 && res_writes[0].at == cycle + 1) begin
      res_driven    <= 1'b1;
      res_valid     <= 1'b1;
      res.y[0]      <= res_writes[0].y[0];
      res.y[1]      <= res_writes[0].y[1];
      res.y[2]      <= res_writes[0].y[2];
      res.lane      <= res_writes[0].lane;
      res.all_lanes <= 1'b0;
      void'(res_writes.pop_front());
    end else if (res_driven) begin
      res_valid <= 1'b0;
    end
  end

  task automatic offer_ahead(input batch_t offers[$]);
    int unsigned acked = 0;
    int unsigned request = 0;
    int unsigned filled[$];
    fork
      begin
        foreach (offers[n]) begin
          while (n >= 2 && acked + 1 < n) begin
            @(posedge clk);
          end
          if (request < cycle + 1) begin
            request = cycle + 1;
          end
          for (int l = 0; l < NumLanes; l++) begin
            if (offers[n].mask[l]) begin
              res_writes.push_back('{at: request + res_delay, lane: LaneWidth'(l),
                                     y: offers[n].y[l]});
              request += 1 + $urandom_range(ahead_gap);
            end
          end
          filled.push_back(res_writes[$].at);
        end
      end
      begin
        foreach (offers[n]) begin
          while (filled.size() <= n || cycle < filled[n] || gate_pending >= max_pending) begin
            @(posedge clk);
          end
          batch_valid <= 1'b1;
          batch_mask  <= offers[n].mask;
          batch_last  <= offers[n].last;
          do @(posedge clk); while (!batch_ack);
          batch_valid <= 1'b0;
          acked++;
        end
      end
    join
  endtask

  task automatic gate_done_pulse();
    gate_rsp  <= next_gate_rsp;
    gate_done <= 1'b1;
    @(posedge clk);
    gate_done <= 1'b0;
  endtask

  task automatic gate_step(input ovf_step_req_t step);
    int pending;
    batch_t b;
    batch_t offers[$];
    unique case (step.kind)
      StepGate: begin
        pending = batches.size();
        offers  = batches;
        repeat (gate_lead) @(posedge clk);
        fork
          begin
            while (pending > 0) begin
              @(posedge clk);
              if (dist_valid) begin
                b = batches.pop_front();
                for (int l = 0; l < NumLanes; l++) begin
                  if (b.mask[l]) begin
                    check_real($sformatf("distance lane %0d", l), r32(distance[l]),
                               dist_expect.pop_front(), dist_tol.pop_front());
                  end
                end
                pending--;
              end
            end
          end
          begin
            if (ahead) begin
              offer_ahead(offers);
            end else begin
              foreach (offers[n]) begin
                offer_batch(offers[n], 1'b0);
              end
            end
          end
        join
        repeat (GateTail) @(posedge clk);
        if (gate_pending != 0) begin
          fail("GATE step ends with batches waiting for distances");
        end
        gate_done_pulse();
      end
      StepUpdate: begin
        if (step.matched) begin
          b = batches.pop_front();
          if (b.mask != '1 || !b.last) begin
            fail("an UPDATE batch covers every lane and is the last");
          end
          offer_batch(b, 1'b1);
          @(posedge clk);
          gate_done_pulse();
        end
      end
      StepAssoc: begin
        repeat (2) @(posedge clk);
        gate_done_pulse();
      end
      StepBirth: begin
        birth_det <= next_birth;
        repeat (2) @(posedge clk);
        gate_done_pulse();
      end
      default: ;
    endcase
  endtask

  initial begin
    res_valid   = 1'b0;
    res         = '0;
    batch_valid = 1'b0;
    batch_mask  = '0;
    batch_last  = 1'b0;
    gate_done   = 1'b0;
    gate_rsp    = '0;
    birth_det   = '0;
    forever begin
      @(posedge clk);
      if (step_start) begin
        gate_step(step_cur);
      end
    end
  end

  // CHECKS
  task automatic check_real(input string what, input real got, input real expected, input real tol);
    real diff;
    checks++;
    diff = got - expected;
    if (diff < 0.0) begin
      diff = -diff;
    end
    if (!(diff <= tol)) begin
      fail($sformatf("%s: got %g expected %g (tolerance %g)", what, got, expected, tol));
    end
  endtask

  function automatic f32_t mem_word(input int slot, input int word);
    return mem[slot][word/RowWidth][32*(word%RowWidth)+:32];
  endfunction

  // STEPS
  function automatic string step_label(input ovf_step_req_t req);
    string names[Kinds] = '{"SETUP", "PREDICT", "GATE", "ASSOC", "UPDATE", "BIRTH"};
    int candidates = 0;
    if (req.kind == StepGate) begin
      foreach (batches[n]) begin
        candidates += $countones(batches[n].mask);
      end
      return $sformatf("GATE %0d cand", candidates);
    end
    if (req.kind == StepUpdate) begin
      return req.matched ? "UPDATE hit" : "UPDATE miss";
    end
    return names[req.kind];
  endfunction

  task automatic run_step(input ovf_step_req_t req);
    string label;
    int unsigned cycles;
    label = step_label(req);
    step_req   <= req;
    step_valid <= 1'b1;
    do @(posedge clk); while (!step_ready);
    step_valid <= 1'b0;
    do @(posedge clk); while (!step_done);
    last_rsp = step_rsp;
    cycles   = 32'(step_rsp.cycles);
    if (!cycles_count.exists(label)) begin
      cycles_sum[label]   = 0;
      cycles_max[label]   = 0;
      cycles_count[label] = 0;
    end
    cycles_sum[label] += cycles;
    cycles_count[label]++;
    if (cycles > cycles_max[label]) begin
      cycles_max[label] = cycles;
    end
    repeat (2) @(posedge clk);
  endtask

  // COMMAND FILE
  task automatic run_commands(input string path);
    int fd;
    int code;
    string cmd;
    int unsigned a, b, c, d, e, f, g;
    logic [63:0] x, t;
    int unsigned words[16];
    ovf_step_req_t req;
    batch_t bt;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", cmd);
      if (code != 1) begin
        break;
      end
      case (cmd)
        "ctx": begin
          code = $fscanf(fd, "%d", a);
          for (int n = 0; n < 16; n++) begin
            code = $fscanf(fd, "%h", words[n]);
          end
          frame_ctx[a].desc.dt            = words[0];
          frame_ctx[a].desc.cos_psi       = words[1];
          frame_ctx[a].desc.sin_psi       = words[2];
          frame_ctx[a].desc.tx            = words[3];
          frame_ctx[a].desc.ty            = words[4];
          frame_ctx[a].desc.ex            = words[5];
          frame_ctx[a].desc.ey            = words[6];
          frame_ctx[a].params.q           = words[7];
          frame_ctx[a].params.gamma       = words[8];
          frame_ctx[a].params.var_range   = words[9];
          frame_ctx[a].params.var_azimuth = words[10];
          frame_ctx[a].params.var_doppler = words[11];
          frame_ctx[a].params.p0_pos      = words[12];
          frame_ctx[a].params.p0_vel      = words[13];
          frame_ctx[a].params.p0_acc      = words[14];
          frame_ctx[a].params.r_min       = words[15];
        end
        "mem": begin
          code = $fscanf(fd, "%d %d %d %h", a, b, c, d);
          mem[b][c/RowWidth][32*(c%RowWidth)+:32] = d;
        end
        "step": begin
          code = $fscanf(fd, "%d %d %d %d %d %d %d", a, b, c, d, e, f, g);
          req = '0;
          req.kind = ovf_step_e'(a);
          req.client = ClientWidth'(b);
          req.slot = SlotWidth'(c);
          req.det = DetWidth'(d);
          req.matched = e[0];
          req.npd = f[0];
          req.below_rmin = g[0];
          run_step(req);
        end
        "chk": begin
          code = $fscanf(fd, "%d %d %d %d %h %h", a, b, c, d, x, t);
          if (a == 0) begin
            check_real($sformatf("client %0d slot %0d word %0d", b, c, d), r32(mem_word(c, d)),
                       $bitstoreal(x), $bitstoreal(t));
          end else begin
            check_real($sformatf("client %0d constant %0d", b, d), r32(u_dut.const_q[b][d]),
                       $bitstoreal(x), $bitstoreal(t));
          end
        end
        "chkw": begin
          code = $fscanf(fd, "%d %d %d %h", a, b, c, d);
          checks++;
          if (mem_word(b, c) != d) begin
            fail($sformatf("slot %0d word %0d: got %08x expected %08x", b, c, mem_word(b, c), d));
          end
        end
        "chkrsp": begin
          code = $fscanf(fd, "%d %d", a, b);
          checks++;
          if (last_rsp.npd != a[0] || last_rsp.below_rmin != b[0]) begin
            fail($sformatf(
                 "response flags npd %0d below %0d, expected %0d %0d",
                 last_rsp.npd,
                 last_rsp.below_rmin,
                 a,
                 b
                 ));
          end
        end
        "chkgate": begin
          code = $fscanf(fd, "%d %d", a, b);
          checks++;
          if (last_rsp.gate_more != a[0] || last_rsp.rescan != b[0]) begin
            fail("GATE response");
          end
        end
        "chkassoc": begin
          code = $fscanf(fd, "%d", a);
          checks++;
          if (last_rsp.proposals != ProposalWidth'(a)) begin
            fail("ASSOC response");
          end
        end
        "chkfin": begin
          code = $fscanf(fd, "%d %d %d", a, b, c);
          checks++;
          if (last_fin.birth != a[0] || last_fin.hit != b[0] || last_fin.det_index != c) begin
            fail($sformatf(
                 "finish request birth %0d hit %0d det %0d",
                 last_fin.birth,
                 last_fin.hit,
                 last_fin.det_index
                 ));
          end
        end
        "batch": begin
          code = $fscanf(fd, "%d %d", a, b);
          bt.mask = NumLanes'(a);
          bt.last = b[0];
          for (int l = 0; l < NumLanes; l++) begin
            if (bt.mask[l]) begin
              for (int k = 0; k < 3; k++) begin
                code = $fscanf(fd, "%h", bt.y[l][k]);
              end
            end
          end
          batches.push_back(bt);
        end
        "chkdist": begin
          code = $fscanf(fd, "%d %h %h", a, x, t);
          dist_expect.push_back($bitstoreal(x));
          dist_tol.push_back($bitstoreal(t));
        end
        "grsp": begin
          code = $fscanf(fd, "%d %h %d %d %d", a, b, c, d, e);
          next_gate_rsp = '0;
          next_gate_rsp.det_index = a;
          next_gate_rsp.distance = b;
          next_gate_rsp.more = c[0];
          next_gate_rsp.rescan = d[0];
          next_gate_rsp.proposals = ProposalWidth'(e);
        end
        "birth": begin
          code = $fscanf(fd, "%h %h %h %d", a, b, c, d);
          next_birth.range = a;
          next_birth.azimuth = b;
          next_birth.doppler = c;
          next_birth.index = DetWidth'(d);
        end
        "finish": begin
          code = $fscanf(fd, "%d", a);
          if (checks != a) begin
            fail($sformatf("ran %0d checks, the reference wrote %0d", checks, a));
          end
        end
        default: $fatal(1, "unknown command %s", cmd);
      endcase
    end
    $fclose(fd);
  endtask

  // MAIN
  initial begin
    string path;
    budget["SETUP"]        = 150;
    budget["PREDICT"]      = 240;
    budget["GATE 32 cand"] = 90;
    budget["ASSOC"]        = 10;
    budget["UPDATE hit"]   = 240;
    budget["UPDATE miss"]  = 40;
    budget["BIRTH"]        = 50;
    step_valid             = 1'b0;
    step_req               = '0;
    for (int c = 0; c < Clients; c++) begin
      frame_ctx[c] = '0;
    end
    if (!$value$plusargs("cmd=%s", path)) begin
      $fatal(1, "no +cmd= file given");
    end
    void'($value$plusargs("stall=%d", stall_percent));
    trace = $test$plusargs("trace");
    if ($test$plusargs("unit_latency")) begin
      model_latency  = UnitModelLatency;
      rsqrt_latency  = UnitRsqrtLatency;
      sqrt_latency   = UnitSqrtLatency;
      sincos_latency = UnitSincosLatency;
    end
    if ($test$plusargs("ahead")) begin
      void'($value$plusargs("ahead=%d", ahead_gap));
      ahead       = 1'b1;
      max_pending = AheadMaxPending;
    end
    if ($test$plusargs("fast_gate")) begin
      res_delay = 0;
      gate_lead = 0;
    end
    void'($urandom(1234));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    run_commands(path);
    $display("calls MODEL %0d RSQRT %0d SINCOS %0d, residual delay %0d, track stall %0d%%",
             model_latency, rsqrt_latency, sincos_latency, res_delay, stall_percent);
    foreach (cycles_count[label]) begin
      $display("cycles %-13s steps %3d mean %6.1f max %4d budget %4s %s", label,
               cycles_count[label], real'(cycles_sum[label]) / cycles_count[label],
               cycles_max[label], budget.exists(label) ? $sformatf("%0d", budget[label]) : "-",
               !budget.exists(label
               ) ? "" : (cycles_max[label] <= budget[label] ? "met" : "MISSED"));
    end
    $display("engine: %0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) begin
      $fatal(1, "FAILED");
    end
    $display("PASSED");
    $finish;
  end

endmodule
