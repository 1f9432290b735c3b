// Measurement unit testbench: calls against float64, residuals bit for bit.
module ovf_meas_tb;
  import ovf_pkg::*;

  localparam ovf_cfg_t Cfg = OvfDefaultCfg;
  localparam int unsigned Clients = Cfg.Clients;
  localparam int unsigned Words = MeasResults;
  localparam int unsigned Categories = 16;
  localparam int unsigned Funcs = 5;
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned Seed = 7;
  localparam f32_t CanonicalNan = 32'h7fc0_0000;

  // Bounds in ulp per category, see meas_ref.py for the order
  localparam real Bound[Categories] = '{
      0.0,
      1.0,
      1.0,
      2.0,
      2.0,
      2.0,
      1.0,
      2.0,
      2.0,
      2.0,
      2.0,
      2.0,
      2.0,
      2.0,
      2.0,
      2.0
  };
  localparam string CategoryName[Categories] = '{
      "-",
      "recip",
      "sqrt",
      "rsqrt",
      "cos",
      "sin",
      "model r",
      "model azimuth",
      "model doppler",
      "model 1/r",
      "model dr/dpx",
      "model dr/dpy",
      "model da/dpx",
      "model da/dpy",
      "model dv/dpx",
      "model dv/dpy"
  };
  localparam string FuncName[Funcs] = '{"MODEL", "RSQRT", "RECIP", "SQRT", "SINCOS"};

  logic              clk;
  logic              rst_n;
  ovf_meas_ctx_t     meas_ctx      [Clients];
  logic              req_valid;
  ovf_meas_req_t     req;
  logic              req_ready;
  logic              rsp_valid;
  ovf_meas_rsp_t     rsp;
  logic              res_req_valid;
  ovf_residual_req_t res_req;
  logic              res_valid;
  ovf_residual_t     res;

  ovf_meas #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .meas_ctx_i     (meas_ctx),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .req_ready_o    (req_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .res_req_valid_i(res_req_valid),
      .res_req_i      (res_req),
      .res_valid_o    (res_valid),
      .res_o          (res)
  );

  // CLOCK, RESET AND WATCHDOG
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // SCORE
  int unsigned errors;
  real         worst       [Categories];
  int unsigned checked     [Categories];
  int unsigned by_tolerance[Categories];
  int unsigned latency_min [     Funcs];
  int unsigned latency_max [     Funcs];
  int unsigned calls       [     Funcs];

  function automatic real pow2(int exponent);
    real value;
    value = 1.0;
    for (int i = 0; i < exponent; i++) value = value * 2.0;
    for (int i = 0; i > exponent; i--) value = value / 2.0;
    return value;
  endfunction

  function automatic real f32_value(f32_t bits);
    real magnitude;
    if (bits[30:23] == 8'hff) magnitude = pow2(128);
    else if (bits[30:23] == 8'h00) magnitude = real'(bits[22:0]) * pow2(-149);
    else magnitude = (1.0 + real'(bits[22:0]) / 8388608.0) * pow2(int'(bits[30:23]) - 127);
    return bits[31] ? -magnitude : magnitude;
  endfunction

  function automatic real ulp_of(logic [63:0] ref_bits);
    int exponent;
    exponent = int'(ref_bits[62:52]) - 1023;
    if (exponent < -126) exponent = -126;
    return pow2(exponent - 23);
  endfunction

  // Returns 1 when the word passes
  function automatic bit check_word(f32_t dut, logic [63:0] ref_bits, logic [63:0] tol_bits,
                                    int category, output real error);
    real ref_value;
    real tolerance;
    real diff;
    bit  ref_nan;
    bit  ref_inf;
    bit  dut_nan;
    error     = 0.0;
    ref_value = $bitstoreal(ref_bits);
    tolerance = $bitstoreal(tol_bits);
    ref_nan   = ref_bits[62:52] == 11'h7ff && ref_bits[51:0] != '0;
    ref_inf   = ref_bits[62:52] == 11'h7ff && ref_bits[51:0] == '0;
    dut_nan   = dut[30:23] == 8'hff && dut[22:0] != '0;
    if (ref_nan) return dut == CanonicalNan;
    if (dut_nan) return 1'b0;
    if (ref_inf || ref_value >= pow2(128) || ref_value <= -(pow2(128))) begin
      return dut == {ref_bits[63], 31'h7f80_0000};
    end
    if (ref_value == 0.0 && tolerance == 0.0) return dut == {ref_bits[63], 31'h0};
    diff  = f32_value(dut) - ref_value;
    diff  = diff < 0.0 ? -diff : diff;
    error = diff / ulp_of(ref_bits);
    if (error <= Bound[category]) return 1'b1;
    if (diff <= tolerance) begin
      error = -1.0;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // CALLS
  task automatic run_calls(string path);
    int                 fd;
    int                 count;
    int                 func;
    int                 client;
    f32_t               operand [    4];
    f32_t               ctx     [    3];
    int                 flag;
    logic        [63:0] ref_bits[Words];
    logic        [63:0] tol_bits[Words];
    int                 category[Words];
    int unsigned        latency;
    int unsigned        line;
    real                error;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    line = 0;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h",
          func,
          client,
          operand[0],
          operand[1],
          operand[2],
          operand[3],
          ctx[0],
          ctx[1],
          ctx[2],
          flag
      );
      if (count <= 0) break;
      if (count != 10) $fatal(1, "%s line %0d: bad call fields", path, line + 1);
      for (int w = 0; w < Words; w++) begin
        count = $fscanf(fd, "%h %h %h", ref_bits[w], tol_bits[w], category[w]);
        if (count != 3) $fatal(1, "%s line %0d: bad expected fields", path, line + 1);
      end
      line++;

      repeat ($urandom_range(0, 3)) @(posedge clk);
      for (int c = 0; c < Clients; c++) begin
        meas_ctx[c] <= '{ex: $urandom, ey: $urandom, r_min: $urandom};
      end
      meas_ctx[client] <= '{ex: ctx[0], ey: ctx[1], r_min: ctx[2]};
      req_valid        <= 1'b1;
      req.func         <= ovf_meas_func_e'(func);
      req.client       <= ClientWidth'(client);
      req.operand[0]   <= operand[0];
      req.operand[1]   <= operand[1];
      req.operand[2]   <= operand[2];
      req.operand[3]   <= operand[3];
      do @(posedge clk); while (!req_ready);
      req_valid <= 1'b0;
      req       <= '0;
      for (int c = 0; c < Clients; c++)
      meas_ctx[c] <= '{ex: $urandom, ey: $urandom, r_min: $urandom};
      do @(posedge clk); while (!rsp_valid);
      #1 latency = last_latency;

      calls[func]++;
      if (latency < latency_min[func]) latency_min[func] = latency;
      if (latency > latency_max[func]) latency_max[func] = latency;
      if (flag != 2 && rsp.flag != flag[0]) begin
        errors++;
        if (errors < 20)
          $display(
              "ERROR line %0d %s: flag %0d, expected %0d", line, FuncName[func], rsp.flag, flag
          );
      end
      for (int w = 0; w < Words; w++) begin
        if (category[w] == 0) continue;
        checked[category[w]]++;
        if (!check_word(rsp.result[w], ref_bits[w], tol_bits[w], category[w], error)) begin
          errors++;
          if (errors < 20) begin
            $display(
                "ERROR line %0d %s word %0d: %h, expected %g (%0.2f ulp), operands %h %h %h %h",
                line, CategoryName[category[w]], w, rsp.result[w], $bitstoreal(ref_bits[w]), error,
                operand[0], operand[1], operand[2], operand[3]);
          end
        end
        if (error < 0.0) by_tolerance[category[w]]++;
        else if (error > worst[category[w]]) worst[category[w]] = error;
      end
    end
    $fclose(fd);
    if (line == 0) $fatal(1, "%s holds no calls", path);
  endtask

  // RESIDUALS
  typedef struct {
    f32_t z[3];
    f32_t h[3];
    int   lane;
    int   all_lanes;
    f32_t y[3];
  } residual_t;

  residual_t       residual_set  [$];
  longint unsigned residual_issue[$];
  int unsigned     residual_seen;

  task automatic load_residuals(string path);
    int        fd;
    int        count;
    residual_t row;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h",
          row.z[0],
          row.z[1],
          row.z[2],
          row.h[0],
          row.h[1],
          row.h[2],
          row.lane,
          row.all_lanes,
          row.y[0],
          row.y[1],
          row.y[2]
      );
      if (count <= 0) break;
      if (count != 11) $fatal(1, "%s: bad residual fields", path);
      residual_set.push_back(row);
    end
    $fclose(fd);
    if (residual_set.size() == 0) $fatal(1, "%s holds no residuals", path);
  endtask

  task automatic drive_residuals();
    foreach (residual_set[i]) begin
      if ($urandom_range(0, 3) == 0) begin
        res_req_valid <= 1'b0;
        repeat ($urandom_range(1, 4)) @(posedge clk);
      end
      res_req_valid     <= 1'b1;
      res_req.z[0]      <= residual_set[i].z[0];
      res_req.z[1]      <= residual_set[i].z[1];
      res_req.z[2]      <= residual_set[i].z[2];
      res_req.h[0]      <= residual_set[i].h[0];
      res_req.h[1]      <= residual_set[i].h[1];
      res_req.h[2]      <= residual_set[i].h[2];
      res_req.lane      <= LaneWidth'(residual_set[i].lane);
      res_req.all_lanes <= residual_set[i].all_lanes[0];
      @(posedge clk);
    end
    res_req_valid <= 1'b0;
    repeat (ResidualLatency + 2) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      residual_t expect_row;
      longint unsigned issued;
      if (residual_seen >= residual_set.size() || residual_issue.size() == 0) begin
        $fatal(1, "residual output without a request");
      end
      expect_row = residual_set[residual_seen];
      issued     = residual_issue.pop_front();
      if (cycle - issued != ResidualLatency) begin
        errors++;
        $display("ERROR residual %0d: latency %0d", residual_seen, cycle - issued);
      end
      if (res.y[0] != expect_row.y[0] || res.y[1] != expect_row.y[1] ||
          res.y[2] != expect_row.y[2] || res.lane != LaneWidth'(expect_row.lane) ||
          res.all_lanes != expect_row.all_lanes[0]) begin
        errors++;
        if (errors < 20) begin
          $display(
              "ERROR residual %0d: %h %h %h lane %0d/%0d, expected %h %h %h, z %h %h %h h %h %h %h",
              residual_seen, res.y[0], res.y[1], res.y[2], res.lane, res.all_lanes,
              expect_row.y[0], expect_row.y[1], expect_row.y[2], expect_row.z[0], expect_row.z[1],
              expect_row.z[2], expect_row.h[0], expect_row.h[1], expect_row.h[2]);
        end
      end
      residual_seen++;
    end
    if (rst_n && res_req_valid) residual_issue.push_back(cycle);
  end

  // Call latency, accept edge to response edge
  longint unsigned accept_cycle;
  int unsigned     last_latency;

  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) accept_cycle = cycle;
    if (rst_n && rsp_valid) last_latency = int'(cycle - accept_cycle);
  end

  // MAIN
  initial begin
    string dir;
    void'($urandom(Seed));
    if (!$value$plusargs("dir=%s", dir)) dir = "build/meas";
    cycle         = 0;
    errors        = 0;
    residual_seen = 0;
    rst_n         = 1'b0;
    req_valid     = 1'b0;
    req           = '0;
    res_req_valid = 1'b0;
    res_req       = '0;
    for (int c = 0; c < Clients; c++) meas_ctx[c] = '0;
    for (int k = 0; k < Categories; k++) begin
      worst[k]        = 0.0;
      checked[k]      = 0;
      by_tolerance[k] = 0;
    end
    for (int f = 0; f < Funcs; f++) begin
      latency_min[f] = 1000;
      latency_max[f] = 0;
      calls[f]       = 0;
    end
    load_residuals({dir, "/residuals.txt"});
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    fork
      run_calls({dir, "/calls.txt"});
      drive_residuals();
    join

    for (int f = 0; f < Funcs; f++) begin
      $display("latency %-7s %6d calls, %0d to %0d cycles", FuncName[f], calls[f], latency_min[f],
               latency_max[f]);
      if (calls[f] == 0) begin
        errors++;
        $display("ERROR no %s calls", FuncName[f]);
      end
    end
    for (int k = 1; k < Categories; k++) begin
      $display(
          "worst %-14s %6d words, %0.3f ulp (bound %0.0f), %0d within the cancellation tolerance",
          CategoryName[k], checked[k], worst[k], Bound[k], by_tolerance[k]);
    end
    $display("residuals %0d of %0d checked", residual_seen, residual_set.size());
    if (residual_seen != residual_set.size()) errors++;
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
