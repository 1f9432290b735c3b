module tb_rdp_fft #(
    parameter int unsigned MaxFft = 512
);
  import ovf_rdp_pkg::*;

  localparam ovf_rdp_cfg_t Cfg = '{
      MaxRangeFft: MaxFft,
      MaxDopplerFft: (MaxFft == 256) ? 64 : 256,
      DescQueueDepth: RdpDefaultCfg.DescQueueDepth,
      ComplQueueDepth: RdpDefaultCfg.ComplQueueDepth,
      AxiAddrWidth: RdpDefaultCfg.AxiAddrWidth,
      AxiIdWidth: RdpDefaultCfg.AxiIdWidth
  };
  localparam int ResetCycles = 5;
  localparam int SilenceSlack = 64;  // cycles past a vector's length that must stay silent
  localparam int ProgressLimit = 20000;  // cycles without a transfer while work is pending
  localparam int LongRunPermille = 4;
  localparam int LongRunMin = 40;
  localparam int LongRunMax = 400;
  localparam int HeaderFields = 12;
  localparam int SampleFields = 4;

  typedef struct {
    int size_log;
    int scale;
    int vectors;
    int in_gap;
    int out_stall;
    int long_runs;
    int clear_after;
    longint saturations;
    int throughput;
    int hold_after;  // a long stall starts this many cycles into the group
    int hold_length;
    int hold_side;  // 1 input, 2 output, 3 both
    int first;
  } group_t;

  logic clk;
  logic rst_n;
  logic clear;
  logic drain;
  logic idle;
  logic [LogWidth-1:0] size_log;
  logic [MaxFftLog-1:0] scale;
  logic in_valid;
  logic in_ready;
  rdp_sample_t in_sample;
  logic out_valid;
  logic out_ready;
  rdp_sample_t out_sample;
  logic [4:0] saturation;

  ovf_rdp_fft #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .size_log_i (size_log),
      .scale_i    (scale),
      .clear_i    (clear),
      .drain_i    (drain),
      .in_valid_i (in_valid),
      .in_i       (in_sample),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_o      (out_sample),
      .out_ready_i(out_ready),
      .idle_o     (idle),
      .sat_o      (saturation)
  );

  // Only the build named by +max_fft runs; the others keep their clocks still
  bit active;
  int selected;

  initial begin
    clk = 1'b0;
    wait (active);
    forever #5 clk = !clk;
  end

  group_t groups[$];
  rdp_sample_t stimulus[$];
  rdp_sample_t expected[$];
  int results_file;

  longint cycle;
  longint last_progress;
  int failures;
  int max_reports;
  int group_index;
  int in_index;
  int in_end;
  int out_index;
  int out_end;
  int in_block;
  int out_block;
  int in_gap;
  int out_stall;
  int long_runs;
  longint hold_from;
  longint hold_until;
  logic [1:0] hold_side;  // bit 0 stalls the input, bit 1 the output
  bit in_pending;
  bit held_valid;
  rdp_sample_t held_sample;
  longint saturation_sum;
  longint in_first_cycle;
  longint in_last_cycle;
  longint total_saturations;
  int clears;
  int quiet_groups;

  // REPORTING
  function automatic void fail(input string message);
    failures++;
    $display("FAIL cycle %0d group %0d (size %0d, scale %03x): %s", cycle, group_index,
             1 << size_log, scale, message);
    if (failures >= max_reports) begin
      $fatal(1, "stopped after %0d failures", failures);
    end
  endfunction

  function automatic string show(input rdp_sample_t sample);
    int re;
    int im;
    re = int'(sample.i);
    im = int'(sample.q);
    return $sformatf("(%0d, %0d)", re, im);
  endfunction

  // STIMULUS FILE
  task automatic load_stimulus();
    string path;
    int file;
    int count;
    int fields;
    group_t group;
    logic [15:0] word[SampleFields];

    if (!$value$plusargs("stimulus=%s", path)) $fatal(1, "no +stimulus=<file> given");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(file, "%d\n", count) != 1 || count <= 0) $fatal(1, "bad group count in %s", path);
    for (int index = 0; index < count; index++) begin
      fields = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d %d %d\n",
          group.size_log,
          group.scale,
          group.vectors,
          group.in_gap,
          group.out_stall,
          group.long_runs,
          group.clear_after,
          group.saturations,
          group.throughput,
          group.hold_after,
          group.hold_length,
          group.hold_side
      );
      if (fields != HeaderFields) $fatal(1, "group %0d: read %0d header fields", index, fields);
      group.first = stimulus.size();
      groups.push_back(group);
      for (int sample = 0; sample < group.vectors << group.size_log; sample ++) begin
        fields = $fscanf(file, "%h %h %h %h\n", word[0], word[1], word[2], word[3]);
        if (fields != SampleFields) $fatal(1, "group %0d sample %0d: bad line", index, sample);
        stimulus.push_back('{q: word[1], i: word[0]});
        expected.push_back('{q: word[3], i: word[2]});
      end
    end
    $fclose(file);
    if (!$value$plusargs("results=%s", path)) $fatal(1, "no +results=<file> given");
    results_file = $fopen(path, "w");
    if (results_file == 0) $fatal(1, "cannot open %s", path);
  endtask

  // ONE CYCLE
  // Inputs change at the falling edge and transfers are decided one time unit
  // later, when the DUT's ready and valid have settled for the next rising edge.
  task automatic step(input bit send, input bit stall_output);
    bit pending;

    if (!in_pending) begin
      in_valid  = 1'b0;
      in_sample = rdp_sample_t'($urandom);
      if (hold_side[0] && cycle >= hold_from && cycle < hold_until) begin
        send = 1'b0;
      end
      if (send && in_index < in_end) begin
        if (in_block > 0) begin
          in_block--;
        end else if (long_runs != 0 && $urandom_range(999) < LongRunPermille) begin
          in_block = $urandom_range(LongRunMax, LongRunMin);
        end else if ($urandom_range(99) >= in_gap) begin
          in_valid  = 1'b1;
          in_sample = stimulus[in_index];
        end
      end
    end
    if (out_block > 0) begin
      out_block--;
      out_ready = 1'b0;
    end else if (long_runs != 0 && $urandom_range(999) < LongRunPermille) begin
      out_block = $urandom_range(LongRunMax, LongRunMin);
      out_ready = 1'b0;
    end else begin
      out_ready = $urandom_range(99) >= out_stall;
    end
    if (stall_output || (hold_side[1] && cycle >= hold_from && cycle < hold_until)) begin
      out_ready = 1'b0;
    end
    #1;

    // output: held while stalled, then compared in order
    // clear_i overrides the handshake, so a stalled output may vanish in its cycle
    if (held_valid && !clear && (!out_valid || out_sample !== held_sample)) begin
      fail($sformatf(
           "output changed while stalled: held %s, now valid %b %s",
           show(
               held_sample
           ),
           out_valid,
           show(
               out_sample
           )
           ));
    end
    if (out_valid && out_ready) begin
      last_progress = cycle;
      if (out_index >= out_end) begin
        fail($sformatf("unexpected output %s", show(out_sample)));
      end else begin
        if (out_sample !== expected[out_index]) begin
          fail($sformatf(
               "vector %0d bin %0d: expected %s, seen %s",
               (out_index - groups[group_index].first) >> size_log,
               (out_index - groups[group_index].first) & ((1 << size_log) - 1),
               show(
                   expected[out_index]
               ),
               show(
                   out_sample
               )
               ));
        end
        $fwrite(results_file, "%0d %0d %0d\n", group_index, int'(out_sample.i), int'(out_sample.q));
        out_index++;
      end
    end
    held_valid  = out_valid && !out_ready;
    held_sample = out_sample;
    if ($isunknown(saturation)) fail("sat_o unknown");
    else saturation_sum += longint'(saturation);

    // input
    in_pending = in_valid && !in_ready;
    if (in_valid && in_ready) begin
      if (in_index == groups[group_index].first) in_first_cycle = cycle;
      in_last_cycle = cycle;
      last_progress = cycle;
      in_index++;
    end

    @(negedge clk);
    cycle++;
    pending = in_index < in_end || out_index < out_end;
    if (pending && cycle - last_progress > longint'(ProgressLimit)) begin
      $fatal(
          1,
          "FAIL watchdog: no transfer for %0d cycles in group %0d, input %0d/%0d, output %0d/%0d",
          ProgressLimit, group_index, in_index, in_end, out_index, out_end);
    end
  endtask

  // ONE GROUP
  task automatic run_group(input int index);
    group_t group;
    int size;
    int total;

    group = groups[index];
    group_index = index;
    size = 1 << group.size_log;
    total = group.vectors * size;
    size_log = LogWidth'(group.size_log);
    scale = MaxFftLog'(group.scale);
    in_gap = group.in_gap;
    out_stall = group.out_stall;
    long_runs = group.long_runs;
    hold_from = cycle + longint'(group.hold_after);
    hold_until = hold_from + longint'(group.hold_length);
    hold_side = 2'(group.hold_side);
    in_block = 0;
    out_block = 0;
    in_index = group.first;
    in_end = group.first + (group.clear_after >= 0 ? group.clear_after : total);
    out_index = group.first;
    out_end = group.first + total;
    saturation_sum = 0;
    last_progress = cycle;
    repeat (2) step(1'b0, 1'b0);

    while (in_index < in_end) step(1'b1, 1'b0);

    // clear in the middle of a vector or of the drain, then silence
    if (group.clear_after >= 0) begin
      while (in_pending) step(1'b1, 1'b0);
      drain = group.clear_after == total;
      repeat ($urandom_range(drain ? size : 8)) step(1'b0, 1'b0);
      clear = 1'b1;
      step(1'b0, 1'b1);
      clear = 1'b0;
      drain = 1'b0;
      held_valid = 1'b0;
      out_index = out_end;
      step(1'b0, 1'b0);
      repeat (2 * size + SilenceSlack) begin
        if (!idle) fail("idle_o low after clear_i");
        step(1'b0, 1'b0);
      end
      clears++;
      return;
    end

    // drain, then silence with drain still high
    drain = 1'b1;
    while (out_index < out_end || !idle) begin
      step(1'b0, 1'b0);
      if (cycle - last_progress > longint'(ProgressLimit)) begin
        $fatal(1,
               "FAIL watchdog: idle_o not raised %0d cycles after the last transfer of group %0d",
               ProgressLimit, index);
      end
    end
    repeat (size + SilenceSlack) step(1'b0, 1'b0);
    if (!idle) fail("idle_o low after the last vector");
    drain = 1'b0;
    step(1'b0, 1'b0);

    if (saturation_sum != group.saturations) begin
      fail($sformatf("saturations: expected %0d, seen %0d", group.saturations, saturation_sum));
    end
    total_saturations += saturation_sum;
    if (group.throughput != 0) begin
      quiet_groups++;
      if (in_last_cycle - in_first_cycle + 1 != longint'(total)) begin
        fail($sformatf(
             "input took %0d cycles for %0d samples without stalls",
             in_last_cycle - in_first_cycle + 1,
             total
             ));
      end
    end
  endtask

  task automatic run_test();
    cycle = 0;
    failures = 0;
    if (!$value$plusargs("max_reports=%d", max_reports)) max_reports = 20;
    clears = 0;
    quiet_groups = 0;
    total_saturations = 0;
    group_index = 0;
    hold_side = 2'b00;
    in_pending = 1'b0;
    held_valid = 1'b0;
    in_index = 0;
    in_end = 0;
    out_index = 0;
    out_end = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    drain = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    size_log = LogWidth'(4);
    scale = '0;
    load_stimulus();

    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (!idle) fail("idle_o low after reset");

    foreach (groups[index]) run_group(index);

    $fclose(results_file);
    $display("fft %0d: %0d groups, %0d samples, %0d clears, %0d saturations, %0d cycles", MaxFft,
             groups.size(), stimulus.size(), clears, total_saturations, cycle);
    if (failures != 0) $fatal(1, "%0d failures", failures);
    $display("TEST PASSED");
    $finish;
  endtask

  initial begin
    active = $value$plusargs("max_fft=%d", selected) && selected == MaxFft;
    if (active) run_test();
  end

endmodule

