// Unit testbench of the deficit round robin scheduler.
module tb_sched;
  import ovf_pkg::*;

  localparam ovf_cfg_t Cfg = '{
      Clients: 4,
      Tracks: 64,
      Detections: 256,
      Lanes: 8,
      DescQueueDepth: 4,
      ComplQueueDepth: 4,
      AxiAddrWidth: 40,
      AxiIdWidth: 4
  };

  localparam int unsigned ClientCount = Cfg.Clients;
  localparam int unsigned MaxLogCycles = 400_000;
  localparam int unsigned ShareWindow = 20_000;
  localparam int unsigned WindowStride = 500;
  localparam int ShareTolerance = 5;  // percentage points
  localparam int unsigned TurnGapCycles = 8;  // as in the scheduler

  logic                             clk;
  logic                             rst_n;

  logic          [            15:0] quantum;
  logic          [             3:0] weight       [ClientCount];
  logic          [ ClientCount-1:0] has_work;
  logic          [ ClientCount-1:0] client_clear;
  logic          [ ClientCount-1:0] step_valid;
  ovf_step_req_t                    step_req     [ClientCount];
  logic          [ ClientCount-1:0] step_grant;
  logic          [ ClientCount-1:0] step_done;
  ovf_step_rsp_t                    step_rsp;
  logic                             eng_valid;
  ovf_step_req_t                    eng_req;
  logic                             eng_ready;
  logic                             eng_accept;
  logic                             fin_drain;
  logic                             list_busy;
  logic                             eng_done;
  ovf_step_rsp_t                    eng_rsp;
  logic          [CounterWidth-1:0] engine_cycles[ClientCount];

  ovf_sched #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .quantum_i      (quantum),
    .weight_i       (weight),
    .has_work_i     (has_work),
    .client_clear_i (client_clear),
    .step_valid_i   (step_valid),
    .step_req_i     (step_req),
    .step_grant_o   (step_grant),
    .step_done_o    (step_done),
    .step_rsp_o     (step_rsp),
    .eng_valid_o    (eng_valid),
    .eng_req_o      (eng_req),
    .eng_ready_i    (eng_ready),
    .eng_accept_o   (eng_accept),
    .fin_drain_i    (fin_drain),
    .list_busy_i    (list_busy),
    .eng_done_i     (eng_done),
    .eng_rsp_i      (eng_rsp),
    .engine_cycles_o(engine_cycles)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int cycle;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // CLIENT MODELS
  // Each client presents one step at a time. The step length travels in the
  // det field so that the engine model can answer with it.
  typedef enum int {
    LenFixed,
    LenUniform,
    LenLong
  } len_mode_e;

  logic      enabled    [ClientCount];
  logic      withdraw   [ClientCount];  // drop a step not granted, and ask for none
  ovf_step_e step_kind  [ClientCount];
  len_mode_e len_mode   [ClientCount];
  int        len_fixed  [ClientCount];
  int        len_low    [ClientCount];
  int        len_high   [ClientCount];
  int        gap_low    [ClientCount];
  int        gap_high   [ClientCount];
  int        first_gap  [ClientCount];  // one long pause after the first step
  int        gap_left   [ClientCount];
  logic      outstanding[ClientCount];
  int        steps_done [ClientCount];
  longint    cycles_sent[ClientCount];
  int        ready_since[ClientCount];
  int        max_wait   [ClientCount];

  function automatic int draw_length(int c);
    case (len_mode[c])
      LenFixed:   return len_fixed[c];
      LenUniform: return len_low[c] + int'($urandom_range(len_high[c] - len_low[c]));
      default: begin
        if ($urandom_range(9) == 0) begin
          return len_high[c] - int'($urandom_range(50));
        end
        return len_low[c] + int'($urandom_range(len_high[c] - len_low[c]) / 4);
      end
    endcase
  endfunction

  for (genvar c = 0; c < ClientCount; c++) begin : g_client
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        step_valid[c]  <= 1'b0;
        outstanding[c] <= 1'b0;
        gap_left[c]    <= 1;
      end else begin
        if (step_grant[c]) begin
          step_valid[c]  <= 1'b0;
          outstanding[c] <= 1'b1;
          if (cycle - ready_since[c] > max_wait[c]) begin
            max_wait[c] <= cycle - ready_since[c];
          end
        end else if (withdraw[c]) begin
          step_valid[c] <= 1'b0;
        end else if (!step_valid[c] && !outstanding[c] && enabled[c]) begin
          if (gap_left[c] <= 1) begin
            step_valid[c]      <= 1'b1;
            step_req[c]        <= '0;
            step_req[c].kind   <= step_kind[c];
            step_req[c].client <= ClientWidth'(c);
            step_req[c].det    <= DetWidth'(draw_length(c));
            ready_since[c]     <= cycle + 1;
          end else begin
            gap_left[c] <= gap_left[c] - 1;
          end
        end
        if (step_done[c]) begin
          outstanding[c] <= 1'b0;
          steps_done[c]  <= steps_done[c] + 1;
          cycles_sent[c] <= cycles_sent[c] + longint'(step_rsp.cycles);
          if (first_gap[c] > 0) begin
            gap_left[c]  <= first_gap[c];
            first_gap[c] <= 0;
          end else begin
            gap_left[c] <= gap_low[c] + int'($urandom_range(gap_high[c] - gap_low[c]));
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < ClientCount; c++) begin
      has_work[c] = enabled[c] || step_valid[c] || outstanding[c];
    end
  end

  // ENGINE MODEL
  // The hold stands for the top level holding a step back while a finish
  // phase drains.
  int   engine_left;
  int   engine_client;
  logic engine_hold;
  int   run_log       [MaxLogCycles];
  int   grant_log     [           $];
  int   grant_cycle   [           $];

  assign eng_ready = (engine_left == 0) && !engine_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_left <= 0;
      eng_done    <= 1'b0;
      eng_rsp     <= '0;
    end else begin
      eng_done <= 1'b0;
      if (eng_valid && eng_ready) begin
        engine_left    <= int'(eng_req.det);
        engine_client  <= int'(eng_req.client);
        eng_rsp        <= '0;
        eng_rsp.cycles <= StepCycleWidth'(eng_req.det);
        grant_log.push_back(int'(eng_req.client));
        grant_cycle.push_back(cycle);
      end else if (engine_left > 0) begin
        engine_left <= engine_left - 1;
        eng_done    <= (engine_left == 2);
      end
    end
  end

  // The engine counts the accept cycle and the done cycle, so a step of n
  // cycles keeps it busy for exactly n cycles.
  always_ff @(posedge clk) begin
    if (cycle < MaxLogCycles) begin
      run_log[cycle] <= (eng_valid && eng_ready) ? int'(eng_req.client)
                      : (engine_left > 1) ? engine_client : -1;
    end
  end

  // Grant and engine port checks. An offer that the engine does not take
  // ends only when its client withdraws the step.
  logic offer_left_q;
  int   offer_client_q;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < ClientCount; c++) begin
        if (step_grant[c] && !step_valid[c]) begin
          fail($sformatf("grant to client %0d without a step", c));
        end
      end
      if (eng_valid && eng_req != step_req[eng_req.client]) begin
        fail($sformatf("engine request is not the client's step"));
      end
      if (offer_left_q && step_valid[offer_client_q]
          && !(eng_valid && int'(eng_req.client) == offer_client_q)) begin
        fail($sformatf("offer to client %0d dropped while it still requests its step",
                       offer_client_q));
      end
      if (eng_accept != (eng_valid && eng_ready)) begin
        fail("accept differs from the engine handshake");
      end
    end
    offer_left_q   <= rst_n && eng_valid && !eng_ready;
    offer_client_q <= int'(eng_req.client);
  end

  // TASKS
  task automatic fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endtask

  task automatic reset_bench();
    rst_n = 1'b0;
    for (int c = 0; c < ClientCount; c++) begin
      enabled[c]     = 1'b0;
      withdraw[c]    = 1'b0;
      step_kind[c]   = StepPredict;
      weight[c]      = 4'd1;
      len_mode[c]    = LenFixed;
      len_fixed[c]   = 10;
      len_low[c]     = 10;
      len_high[c]    = 10;
      gap_low[c]     = 1;
      gap_high[c]    = 1;
      first_gap[c]   = 0;
      steps_done[c]  = 0;
      cycles_sent[c] = 0;
      max_wait[c]    = 0;
      ready_since[c] = 0;
    end
    quantum      = 16'd128;
    client_clear = '0;
    engine_hold  = 1'b0;
    fin_drain    = 1'b0;
    list_busy    = 1'b0;
    grant_log.delete();
    grant_cycle.delete();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    cycle = 0;
    @(posedge clk);
  endtask

  task automatic run_until_grants(int count, int limit);
    int start;
    start = cycle;
    while (grant_log.size() < count) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "watchdog: %0d of %0d grants after %0d cycles", grant_log.size(), count, limit));
        return;
      end
    end
  endtask

  task automatic check_order(string name, int expected[$]);
    for (int i = 0; i < expected.size(); i++) begin
      if (i >= grant_log.size() || grant_log[i] != expected[i]) begin
        fail($sformatf(
             "%s: grant %0d went to client %0d, expected %0d",
             name,
             i,
             (i < grant_log.size()) ? grant_log[i] : -1,
             expected[i]
             ));
        return;
      end
    end
    $display("%s: %0d grants in the expected order", name, expected.size());
  endtask

  // DRR ARITHMETIC
  // Weights 2 and 1, quantum 100, steps of 150 and 60 cycles. Worked by
  // hand: A gains 200 and runs 150, 150 (-100); B gains 100 and runs 60, 60
  // (-20); A 100 runs one (-50); B 80 runs two (-40); A 150 runs one (0);
  // B 60 runs one (0); then the pattern repeats.
  task automatic test_arithmetic();
    int expected[$];
    reset_bench();
    quantum      = 16'd100;
    weight[0]    = 4'd2;
    weight[1]    = 4'd1;
    len_fixed[0] = 150;
    len_fixed[1] = 60;
    enabled[0]   = 1'b1;
    enabled[1]   = 1'b1;
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      expected.push_back(0);
      expected.push_back(0);
      expected.push_back(1);
      expected.push_back(1);
      expected.push_back(0);
      expected.push_back(1);
      expected.push_back(1);
      expected.push_back(0);
      expected.push_back(1);
    end
    run_until_grants(expected.size(), 10_000);
    check_order("arithmetic", expected);
  endtask

  // KEPT DEFICIT
  // Client 0 (30-cycle steps) pauses after its first step with 70 left and
  // keeps it. Client 1 runs one 500-cycle step (-400). Client 0 then has
  // 170 (six steps); client 1's next three turns have no credit, so client 0
  // runs turns of 90, 100, 80 and 90 cycles (3, 4, 3 and 3 steps) before
  // client 1 reaches +100 again.
  task automatic test_kept_deficit();
    int expected[$];
    reset_bench();
    quantum      = 16'd100;
    len_fixed[0] = 30;
    len_fixed[1] = 500;
    first_gap[0] = 200;
    enabled[0]   = 1'b1;
    enabled[1]   = 1'b1;
    expected.push_back(0);
    expected.push_back(1);
    for (int i = 0; i < 6 + 3 + 4 + 3 + 3; i++) begin
      expected.push_back(0);
    end
    expected.push_back(1);
    run_until_grants(expected.size(), 10_000);
    check_order("kept deficit", expected);
  endtask

  // CLEARED DEFICIT
  // Client 1 ends with -400 as above, then loses its work and returns. Its
  // next turn must start from zero, so it runs at once.
  task automatic test_cleared_deficit();
    int expected[$];
    reset_bench();
    quantum      = 16'd100;
    len_fixed[0] = 30;
    len_fixed[1] = 500;
    enabled[0]   = 1'b1;
    enabled[1]   = 1'b1;
    // 0 (x4: 100 70 40 10), 1 (-400)
    run_until_grants(5, 5_000);
    gap_low[1]  = 30;
    gap_high[1] = 30;
    wait (step_done[1]);
    grant_log.delete();
    @(posedge clk);
    enabled[1] = 1'b0;
    repeat (20) @(posedge clk);
    enabled[1] = 1'b1;
    // 0 continues with -20+100 = 80 (3 steps), then 1 with 0+100
    run_until_grants(4, 5_000);
    for (int i = 0; i < 3; i++) begin
      expected.push_back(0);
    end
    expected.push_back(1);
    check_order("cleared deficit", expected);
  endtask

  // WITHDRAWN STEP
  // Client 0 holds the turn and its step is offered while the engine holds
  // it back. It withdraws the step, as a frame does at an early end, and asks
  // for no other. The offer ends in the next cycle, and client 1 takes the
  // engine within the turn gap once the hold ends. Then client 0 withdraws a
  // step that waits while client 1 holds the turn, and client 1 runs on.
  task automatic test_withdrawn_step();
    string name;
    int    start;
    int    withdrawn_at;
    int    first_grant;
    int    resumed;
    name = "withdrawn step";
    reset_bench();
    quantum      = 16'd100;
    len_fixed[0] = 20;
    len_fixed[1] = 20;
    enabled[0]   = 1'b1;
    enabled[1]   = 1'b1;
    run_until_grants(3, 2_000);

    // Offered to a held engine
    start = cycle;
    @(negedge clk);
    while (!(eng_valid && eng_req.client == '0) && cycle - start < 2_000) @(negedge clk);
    engine_hold = 1'b1;
    repeat (3) @(negedge clk);
    if (!eng_valid || eng_req.client != '0 || !step_valid[0]) begin
      fail($sformatf("%s: client 0 not offered to the held engine", name));
    end
    withdraw[0] = 1'b1;
    @(negedge clk);
    withdrawn_at = cycle;
    if (step_valid[0] || eng_valid) fail($sformatf("%s: offer kept after the withdrawal", name));
    first_grant = grant_log.size();
    engine_hold = 1'b0;
    run_until_grants(first_grant + 1, 100);
    resumed = -1;
    if (grant_log.size() > first_grant) begin
      resumed = grant_cycle[first_grant] - withdrawn_at;
      if (grant_log[first_grant] != 1) begin
        fail($sformatf("%s: client %0d granted after the withdrawal", name, grant_log[first_grant]));
      end else if (resumed > int'(TurnGapCycles) + 3) begin
        fail($sformatf("%s: client 1 granted %0d cycles after the withdrawal", name, resumed));
      end
    end
    repeat (300) @(negedge clk);
    for (int i = first_grant; i < grant_log.size(); i++) begin
      if (grant_log[i] == 0) begin
        fail($sformatf("%s: step of client 0 granted after its withdrawal", name));
        break;
      end
    end

    // Waiting behind client 1
    withdraw[0] = 1'b0;
    start = cycle;
    while (!(step_valid[0] && eng_valid && eng_req.client == 2'd1) && cycle - start < 2_000) begin
      @(negedge clk);
    end
    if (!step_valid[0]) fail($sformatf("%s: client 0 does not wait behind client 1", name));
    withdraw[0] = 1'b1;
    first_grant = grant_log.size();
    repeat (300) @(negedge clk);
    for (int i = first_grant; i < grant_log.size(); i++) begin
      if (grant_log[i] == 0) begin
        fail($sformatf("%s: waiting step of client 0 granted after its withdrawal", name));
        break;
      end
    end
    if (grant_log.size() - first_grant < 10) begin
      fail($sformatf("%s: client 1 ran %0d steps after the second withdrawal", name,
                     grant_log.size() - first_grant));
    end
    $display("%s: offer dropped, client 1 granted %0d cycles after the withdrawal", name, resumed);
  endtask

  // START HOLD
  // A step waits while the finish phase drains, except a BIRTH, and an ASSOC
  // also waits while the gate unit writes its lists. A held step is granted
  // once the hold ends.
  task automatic hold_case(string name, ovf_step_e kind, logic drain, logic lists, logic held);
    int grants;
    int waited;
    @(posedge clk);
    #1;
    step_kind[0] = kind;
    fin_drain    = drain;
    list_busy    = lists;
    enabled[0]   = 1'b1;
    grants       = grant_log.size();
    wait (step_valid[0]);
    if (held) begin
      repeat (30) begin
        @(posedge clk);
        if (eng_valid || grant_log.size() != grants) fail($sformatf("%s: step not held", name));
      end
      #1;
      fin_drain = 1'b0;
      list_busy = 1'b0;
    end
    waited = 0;
    while (grant_log.size() == grants && waited < 4) begin
      @(posedge clk);
      waited++;
    end
    if (grant_log.size() == grants) fail($sformatf("%s: step not granted", name));
    #1;
    enabled[0] = 1'b0;
    fin_drain  = 1'b0;
    list_busy  = 1'b0;
    wait (step_done[0]);
    if (held) $display("%s: held, granted %0d cycles after the hold ended", name, waited);
    else $display("%s: granted %0d cycles after the step was offered", name, waited);
  endtask

  task automatic test_start_hold();
    reset_bench();
    len_fixed[0] = 20;
    hold_case("PREDICT beside a drain", StepPredict, 1'b1, 1'b0, 1'b1);
    hold_case("BIRTH beside a drain", StepBirth, 1'b1, 1'b0, 1'b0);
    hold_case("ASSOC beside a list write", StepAssoc, 1'b0, 1'b1, 1'b1);
    hold_case("PREDICT beside a list write", StepPredict, 1'b0, 1'b1, 1'b0);
    hold_case("ASSOC beside a drain", StepAssoc, 1'b1, 1'b0, 1'b1);
    hold_case("BIRTH beside a list write", StepBirth, 1'b0, 1'b1, 1'b0);
  endtask

  // FAIR SHARE
  task automatic test_fair_share(string name, int weights[ClientCount], int low, int high,
                                 len_mode_e mode, int run_cycles, int tolerance, logic windowed);
    int     weight_sum;
    int     worst;
    int     window_count;
    longint used_total;
    int     rounds;
    int     bound;
    int     longest;

    reset_bench();
    weight_sum = 0;
    for (int c = 0; c < ClientCount; c++) begin
      weight[c]   = 4'(weights[c]);
      len_mode[c] = mode;
      len_low[c]  = low;
      len_high[c] = high;
      gap_low[c]  = 1;
      gap_high[c] = 4;
      enabled[c]  = 1'b1;
      weight_sum += weights[c];
    end
    repeat (run_cycles) @(posedge clk);
    for (int c = 0; c < ClientCount; c++) begin
      enabled[c] = 1'b0;
    end
    repeat (high + 10) @(posedge clk);

    // Engine cycles per client
    for (int c = 0; c < ClientCount; c++) begin
      if (longint'(engine_cycles[c]) != cycles_sent[c]) begin
        fail($sformatf(
             "%s: client %0d engine cycles %0d, steps sent %0d",
             name,
             c,
             engine_cycles[c],
             cycles_sent[c]
             ));
      end
    end

    // Share in every window, relative to the cycles the engine was used
    worst        = 0;
    window_count = 0;
    for (int start = 5_000; start + ShareWindow <= run_cycles; start += WindowStride) begin
      int used[ClientCount];
      used_total = 0;
      for (int c = 0; c < ClientCount; c++) used[c] = 0;
      for (int t = start; t < start + ShareWindow; t++) begin
        if (run_log[t] >= 0) begin
          used[run_log[t]]++;
          used_total++;
        end
      end
      for (int c = 0; c < ClientCount; c++) begin
        int share_milli;
        int target_milli;
        int off;
        share_milli = int'((longint'(used[c]) * 1000) / used_total);
        target_milli = weights[c] * 1000 / weight_sum;
        off = (share_milli > target_milli) ? share_milli - target_milli : target_milli - share_milli;
        if (off > worst) worst = off;
      end
      window_count++;
      if (!windowed) break;
    end
    if (!windowed) begin
      // Whole run, from the first window start to the end
      int used[ClientCount];
      used_total = 0;
      worst = 0;
      for (int c = 0; c < ClientCount; c++) used[c] = 0;
      for (int t = 5_000; t < run_cycles; t++) begin
        if (run_log[t] >= 0) begin
          used[run_log[t]]++;
          used_total++;
        end
      end
      for (int c = 0; c < ClientCount; c++) begin
        int off;
        off = int'((longint'(used[c]) * 1000) / used_total) - weights[c] * 1000 / weight_sum;
        if (off < 0) off = -off;
        if (off > worst) worst = off;
      end
    end
    $display("%s: %0d windows, worst share error %0d.%0d points (limit %0d)", name, window_count,
             worst / 10, worst % 10, tolerance);
    if (worst > tolerance * 10) begin
      fail($sformatf("%s: share off by %0d.%0d points", name, worst / 10, worst % 10));
    end

    // Wait bound: every other client may run a full turn (kept deficit plus
    // gain plus one step) in each of the turns a client needs to regain credit
    longest = high;
    for (int c = 0; c < ClientCount; c++) begin
      int turn_sum;
      turn_sum = 0;
      for (int k = 0; k < ClientCount; k++) begin
        if (k != c) begin
          turn_sum += 2 * weights[k] * int'(quantum) + longest + TurnGapCycles + 4;
        end
      end
      rounds = (longest + weights[c] * int'(quantum) - 1) / (weights[c] * int'(quantum)) + 1;
      bound  = rounds * turn_sum;
      $display("%s: client %0d weight %0d, %0d steps, longest wait %0d cycles (bound %0d)", name,
               c, weights[c], steps_done[c], max_wait[c], bound);
      if (max_wait[c] > bound) begin
        fail($sformatf("%s: client %0d waited %0d cycles, bound %0d", name, c, max_wait[c], bound));
      end
    end
  endtask

  // WATCHDOG
  initial begin
    #100_000_000;
    fail("watchdog: test did not finish");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    int fair[ClientCount];
    errors = 0;
    cycle  = 0;
    void'($urandom(32'd7341));
    fair = '{4, 2, 1, 1};

    test_arithmetic();
    test_kept_deficit();
    test_cleared_deficit();
    test_withdrawn_step();
    test_fair_share("fair share 4:2:1:1", fair, 20, 300, LenUniform, 300_000, ShareTolerance, 1'b1);
    test_fair_share("fair share long steps", fair, 20, 300, LenLong, 300_000, ShareTolerance, 1'b1);
    test_fair_share("very long steps", fair, 100, 1000, LenUniform, 300_000, 2, 1'b0);
    test_start_hold();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
