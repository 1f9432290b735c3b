module tb_rdp_cfar #(
    parameter int unsigned MaxRange   = 512,
    parameter int unsigned MaxDoppler = 256
);
  import ovf_rdp_pkg::*;

  localparam ovf_rdp_cfg_t Cfg = '{
      MaxRangeFft: MaxRange,
      MaxDopplerFft: MaxDoppler,
      DescQueueDepth: RdpDefaultCfg.DescQueueDepth,
      ComplQueueDepth: RdpDefaultCfg.ComplQueueDepth,
      AxiAddrWidth: RdpDefaultCfg.AxiAddrWidth,
      AxiIdWidth: RdpDefaultCfg.AxiIdWidth
  };
  localparam int ResetCycles = 5;
  localparam int SilenceCycles = 200;  // after done_o or a clear, no record may follow
  localparam int ProgressLimit = 20000;  // cycles without a transfer while work is pending
  localparam int LongRunPermille = 4;
  localparam int LongRunMin = 40;
  localparam int LongRunMax = 400;
  localparam int HeaderFields = 18;
  localparam real CyclesPerCellTarget = 2.0;

  typedef struct {
    rdp_desc_t desc;
    int in_gap;
    int out_stall;
    int long_runs;
    int clear_after;
    int measure;
    int records;
    int hold_after;  // a long stall starts this many cycles after start_i
    int hold_length;
    int hold_side;  // 1 values, 2 records, 3 both
    string note;
    int first_value;
    int first_record;
  } map_t;

  logic clk;
  logic rst_n;
  rdp_desc_t desc;
  logic start;
  logic clear;
  logic value_valid;
  logic [31:0] value;
  logic value_ready;
  logic rec_valid;
  rdp_record_t record;
  logic rec_ready;
  logic done;

  ovf_rdp_cfar #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .desc_i       (desc),
      .start_i      (start),
      .clear_i      (clear),
      .value_valid_i(value_valid),
      .value_i      (value),
      .value_ready_o(value_ready),
      .rec_valid_o  (rec_valid),
      .rec_o        (record),
      .rec_ready_i  (rec_ready),
      .done_o       (done)
  );

  // Only the build named by +max_range runs; the others keep their clocks still
  bit active;
  int selected;

  initial begin
    clk = 1'b0;
    wait (active);
    forever #5 clk = !clk;
  end

  map_t maps[$];
  logic [31:0] values[$];
  rdp_record_t expected[$];

  longint cycle;
  longint last_progress;
  int failures;
  int max_reports;
  bit verbose;
  int map_index;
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
  rdp_record_t held_record;
  int clears;
  int measured;
  real worst_rate;

  // REPORTING
  function automatic void fail(input string message);
    failures++;
    $display("FAIL cycle %0d map %0d (%s, R %0d, C %0d): %s", cycle, map_index,
             maps[map_index].note, desc.r_bins, desc.c, message);
    if (failures >= max_reports) begin
      $fatal(1, "stopped after %0d failures", failures);
    end
  endfunction

  function automatic string show(input rdp_record_t entry);
    return $sformatf(
        "(r %0d, d %0d, flags %02x, power %0d, doppler noise %0d, range noise %0d)",
        entry.range_bin,
        entry.doppler_bin,
        entry.flags,
        entry.power,
        entry.doppler_noise,
        entry.range_noise
    );
  endfunction

  // STIMULUS FILE
  task automatic load_stimulus();
    string path;
    int file;
    int count;
    int fields;
    int cells;
    map_t map;
    logic [DescBeats-1:0][63:0] words;
    logic [63:0] word0, word1, word2, word3, word4, word5, word6, word7;
    logic [31:0] word;
    logic [63:0] high;
    logic [63:0] low;

    if (!$value$plusargs("stimulus=%s", path)) $fatal(1, "no +stimulus=<file> given");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(file, "%d\n", count) != 1 || count <= 0) $fatal(1, "bad map count in %s", path);
    for (int index = 0; index < count; index++) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h %d %d %d %d %d %d %d %d %d %s\n",
          word0,
          word1,
          word2,
          word3,
          word4,
          word5,
          word6,
          word7,
          map.in_gap,
          map.out_stall,
          map.long_runs,
          map.clear_after,
          map.measure,
          map.records,
          map.hold_after,
          map.hold_length,
          map.hold_side,
          map.note
      );
      if (fields != HeaderFields) $fatal(1, "map %0d: read %0d header fields", index, fields);
      words = {word7, word6, word5, word4, word3, word2, word1, word0};
      map.desc = desc_decode(words);
      map.first_value = values.size();
      map.first_record = expected.size();
      maps.push_back(map);
      cells = int'(map.desc.r_bins) * int'(map.desc.c);
      for (int offset = 0; offset < cells; offset++) begin
        if ($fscanf(file, "%h\n", word) != 1)
          $fatal(1, "map %0d value %0d: bad line", index, offset);
        values.push_back(word);
      end
      for (int entry = 0; entry < map.records; entry++) begin
        if ($fscanf(file, "%h %h\n", high, low) != 2) begin
          $fatal(1, "map %0d record %0d: bad line", index, entry);
        end
        expected.push_back({high, low});
      end
    end
    $fclose(file);
  endtask

  // ONE CYCLE
  // Inputs change at the falling edge and transfers are decided one time unit
  // later, when the DUT's ready and valid have settled for the next rising edge.
  task automatic step(input bit send, input bit stall_output);
    bit pending;

    if (!in_pending) begin
      value_valid = 1'b0;
      value = $urandom;
      if (hold_side[0] && cycle >= hold_from && cycle < hold_until) begin
        send = 1'b0;
      end
      if (send && in_index < in_end) begin
        if (in_block > 0) begin
          in_block--;
        end else if (long_runs != 0 && $urandom_range(999) < LongRunPermille) begin
          in_block = $urandom_range(LongRunMax, LongRunMin);
          if (verbose) $display("cycle %0d: values withheld for %0d cycles", cycle, in_block + 1);
        end else if ($urandom_range(99) >= in_gap) begin
          value_valid = 1'b1;
          value = values[in_index];
        end
      end
    end
    if (out_block > 0) begin
      out_block--;
      rec_ready = 1'b0;
    end else if (long_runs != 0 && $urandom_range(999) < LongRunPermille) begin
      out_block = $urandom_range(LongRunMax, LongRunMin);
      rec_ready = 1'b0;
      if (verbose) $display("cycle %0d: records held back for %0d cycles", cycle, out_block + 1);
    end else begin
      rec_ready = $urandom_range(99) >= out_stall;
    end
    if (stall_output || (hold_side[1] && cycle >= hold_from && cycle < hold_until)) begin
      rec_ready = 1'b0;
    end
    #1;

    // records: held while stalled, then compared in raster order
    // clear_i overrides the handshake, so a stalled output may vanish in its cycle
    if (held_valid && !clear && (!rec_valid || record !== held_record)) begin
      fail($sformatf(
           "record changed while stalled: held %s, now valid %b %s",
           show(
               held_record
           ),
           rec_valid,
           show(
               record
           )
           ));
    end
    if (rec_valid && rec_ready) begin
      last_progress = cycle;
      if (out_index >= out_end) begin
        fail($sformatf("unexpected record %s", show(record)));
      end else begin
        if (record !== expected[out_index]) begin
          fail($sformatf(
               "record %0d: expected %s, seen %s",
               out_index - maps[map_index].first_record,
               show(
                   expected[out_index]
               ),
               show(
                   record
               )
               ));
        end
        out_index++;
      end
    end
    held_valid  = rec_valid && !rec_ready;
    held_record = record;

    in_pending  = value_valid && !value_ready;
    if (value_valid && value_ready) begin
      last_progress = cycle;
      in_index++;
    end

    @(negedge clk);
    cycle++;
    pending = in_index < in_end || out_index < out_end;
    if (pending && cycle - last_progress > longint'(ProgressLimit)) begin
      $fatal(1,
             "FAIL watchdog: no transfer for %0d cycles in map %0d, value %0d/%0d, record %0d/%0d",
             ProgressLimit, map_index, in_index, in_end, out_index, out_end);
    end
  endtask

  // ONE MAP
  task automatic run_map(input int index);
    map_t map;
    int cells;
    longint start_cycle;
    real rate;

    map = maps[index];
    map_index = index;
    cells = int'(map.desc.r_bins) * int'(map.desc.c);
    desc = map.desc;
    in_gap = map.in_gap;
    out_stall = map.out_stall;
    long_runs = map.long_runs;
    in_block = 0;
    out_block = 0;
    in_index = map.first_value;
    in_end = map.first_value + (map.clear_after >= 0 ? map.clear_after : cells);
    out_index = map.first_record;
    out_end = map.first_record + map.records;
    last_progress = cycle;
    if (verbose) begin
      $display("cycle %0d map %0d (%s): R %0d C %0d, tests %b%b%b, modes %0d %0d", cycle, index,
               map.note, desc.r_bins, desc.c, desc.doppler_test, desc.range_test, desc.peak_test,
               desc.doppler_mode, desc.range_mode);
    end
    step(1'b0, 1'b0);

    start = 1'b1;
    start_cycle = cycle;
    hold_from = cycle + longint'(map.hold_after);
    hold_until = hold_from + longint'(map.hold_length);
    hold_side = 2'(map.hold_side);
    step(1'b0, 1'b0);
    start = 1'b0;
    if (done) fail("done_o still high after start_i");

    while (in_index < in_end) step(1'b1, 1'b0);

    // clear in the middle of the map, then silence
    if (map.clear_after >= 0) begin
      while (in_pending) step(1'b1, 1'b0);
      repeat ($urandom_range(8)) step(1'b0, 1'b0);
      clear = 1'b1;
      step(1'b0, 1'b1);
      clear = 1'b0;
      held_valid = 1'b0;
      out_index = out_end;
      repeat (SilenceCycles) step(1'b0, 1'b0);
      clears++;
      return;
    end

    // done only once every record is out, and held
    while (!done) begin
      step(1'b0, 1'b0);
      if (cycle - last_progress > longint'(ProgressLimit)) begin
        $fatal(1, "FAIL watchdog: done_o not raised %0d cycles after the last transfer of map %0d",
               ProgressLimit, index);
      end
    end
    if (out_index != out_end) begin
      fail($sformatf(
           "done_o with %0d of %0d records handed out", out_index - map.first_record, map.records));
    end
    if (map.measure != 0) begin
      rate = real'(cycle - start_cycle) / real'(cells);
      measured++;
      $display("cfar cycles: R %0d C %0d, %0d cycles from start_i to done_o, %.3f a cell",
               desc.r_bins, desc.c, cycle - start_cycle, rate);
      if (map.measure == 2) begin
        if (rate > worst_rate) worst_rate = rate;
        if (rate > CyclesPerCellTarget) fail($sformatf("%.3f cycles a cell", rate));
      end
    end
    repeat (SilenceCycles) begin
      if (!done) fail("done_o dropped before the next start_i");
      step(1'b0, 1'b0);
    end
  endtask

  task automatic run_test();
    cycle = 0;
    failures = 0;
    clears = 0;
    measured = 0;
    worst_rate = 0.0;
    if (!$value$plusargs("max_reports=%d", max_reports)) max_reports = 20;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 1'b0;
    map_index = 0;
    hold_side = 2'b00;
    in_pending = 1'b0;
    held_valid = 1'b0;
    in_index = 0;
    in_end = 0;
    out_index = 0;
    out_end = 0;
    rst_n = 1'b0;
    start = 1'b0;
    clear = 1'b0;
    value_valid = 1'b0;
    value = '0;
    rec_ready = 1'b0;
    load_stimulus();
    desc = maps[0].desc;

    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    foreach (maps[index]) run_map(index);

    $display(
        "cfar %0d/%0d: %0d maps, %0d cells, %0d records, %0d clears, %0d cycles, worst %.3f a cell",
        MaxRange, MaxDoppler, maps.size(), values.size(), expected.size(), clears, cycle,
        worst_rate);
    if (failures != 0) $fatal(1, "%0d failures", failures);
    $display("TEST PASSED");
    $finish;
  endtask

  initial begin
    active = $value$plusargs("max_range=%d", selected) && selected == MaxRange;
    if (active) run_test();
  end

endmodule
