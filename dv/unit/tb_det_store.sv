// Unit test of the detection store: load checks, fences, two buffers and read back.
module tb_det_store #(
  parameter bit          Standalone = 1'b1,
  parameter int unsigned Detections = 256
);
  import ovf_pkg::*;
  import tb_f32_pkg::*;

  localparam ovf_cfg_t Cfg = '{
    Clients:         1,
    Tracks:          64,
    Detections:      Detections,
    Lanes:           8,
    DescQueueDepth:  4,
    ComplQueueDepth: 4,
    AxiAddrWidth:    40,
    AxiIdWidth:      4
  };
  localparam int unsigned MaxCycles = 20000 * Detections / 256;
  localparam string TestName = "tb_det_store";
  localparam logic [31:0] Inf = 32'h7f80_0000;
  localparam logic [31:0] Nan = 32'h7fc0_0000;
  localparam logic [31:0] Pi  = 32'h4049_0fdb;

  logic                     clk;
  logic                     rst_n;
  ovf_buffer_mask_t         clear;
  f32_t                     r_min;
  f32_t                     r_max;
  logic                     load_start;
  ovf_buffer_t              load_buffer;
  logic                     beat_valid;
  logic [63:0]              beat;
  logic                     load_error;
  logic                     load_done;
  ovf_buffer_t              run_buffer;
  logic [DetCountWidth-1:0] stored;
  logic [DetCountWidth-1:0] rejected;
  f32_t                     fences [FencesPerClient];
  logic                     mark_rd_en;
  logic [FenceIndexWidth-1:0] mark_block;
  f32_t                     marks [MarksPerFence];
  logic                     rd_en;
  logic [DetWidth-1:0]      rd_addr;
  ovf_det_t                 rd_data;

  int errors;
  int cycle;
  bit done;

  ovf_det_store #(
    .Cfg         (Cfg),
    .ReadLatency (2)
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .clear_i            (clear),
    .r_min_i            (r_min),
    .r_max_i            (r_max),
    .load_start_i       (load_start),
    .load_buffer_i      (load_buffer),
    .load_beat_valid_i  (beat_valid),
    .load_beat_buffer_i (load_buffer),
    .load_beat_i        (beat),
    .load_error_i       (load_error),
    .load_done_o        (load_done),
    .rejected_o         (rejected),
    .run_buffer_i       (run_buffer),
    .stored_o           (stored),
    .fences_o           (fences),
    .mark_rd_en_i       (mark_rd_en),
    .mark_block_i       (mark_block),
    .marks_o            (marks),
    .rd_en_i           (rd_en),
    .rd_addr_i         (rd_addr),
    .rd_data_o         (rd_data)
  );

  // CLOCK, WATCHDOG AND CHECKS
  `include "ovf_tb_unit_nested.svh"

  // Detections of the list, with what the store must do with each
  logic [31:0] list_range[$];
  logic [31:0] list_azimuth[$];
  logic [31:0] list_doppler[$];
  bit          list_keep[$];

  task automatic push(input logic [31:0] range, input logic [31:0] azimuth,
                      input logic [31:0] doppler, input bit keep);
    list_range.push_back(range);
    list_azimuth.push_back(azimuth);
    list_doppler.push_back(doppler);
    list_keep.push_back(keep);
  endtask

  task automatic clear_list();
    list_range.delete();
    list_azimuth.delete();
    list_doppler.delete();
    list_keep.delete();
  endtask

  task automatic send_list(input int gap_percent);
    @(posedge clk);
    load_start <= 1'b1;
    @(posedge clk);
    load_start <= 1'b0;
    for (int i = 0; i < list_range.size(); i++) begin
      for (int b = 0; b < 2; b++) begin
        while ($urandom_range(99) < gap_percent) begin
          beat_valid <= 1'b0;
          @(posedge clk);
        end
        beat_valid <= 1'b1;
        beat <= (b == 0) ? {list_azimuth[i], list_range[i]} : {32'hdead_beef, list_doppler[i]};
        @(posedge clk);
      end
    end
    beat_valid <= 1'b0;
    @(posedge clk);
    while (!load_done) @(posedge clk);
  endtask

  // Read latency of the store, data registered after the macro
  localparam int ReadCycles = 2;

  task automatic read_entry(input int addr, output ovf_det_t data);
    rd_en   <= 1'b1;
    rd_addr <= DetWidth'(addr);
    @(posedge clk);
    rd_en <= 1'b0;
    repeat (ReadCycles) @(posedge clk);
    data = rd_data;
  endtask

  task automatic read_marks(input int block);
    mark_rd_en <= 1'b1;
    mark_block <= FenceIndexWidth'(block);
    @(posedge clk);
    mark_rd_en <= 1'b0;
    repeat (ReadCycles) @(posedge clk);
  endtask

  // Expected contents of each buffer
  ovf_det_t     expect_entry [DetBuffers][$];
  int           expect_dropped [DetBuffers];
  logic [31:0]  expect_fence [DetBuffers][FencesPerClient];

  task automatic expect_list(input ovf_buffer_t buffer);
    int kept;
    kept = 0;
    expect_entry[buffer].delete();
    expect_dropped[buffer] = 0;
    foreach (expect_fence[buffer][f]) expect_fence[buffer][f] = Inf;
    for (int i = 0; i < list_range.size(); i++) begin
      if (list_keep[i]) begin
        if (kept % 32 == 0) expect_fence[buffer][kept / 32] = list_range[i];
        expect_entry[buffer].push_back('{
          range:   list_range[i],
          azimuth: list_azimuth[i],
          doppler: list_doppler[i],
          index:   DetWidth'(i)
        });
        kept++;
      end else begin
        expect_dropped[buffer]++;
      end
    end
  endtask

  task automatic expect_empty(input ovf_buffer_t buffer);
    expect_entry[buffer].delete();
    expect_dropped[buffer] = 0;
    foreach (expect_fence[buffer][f]) expect_fence[buffer][f] = Inf;
  endtask

  task automatic load_list(input ovf_buffer_t buffer, input int gap_percent);
    load_buffer <= buffer;
    expect_list(buffer);
    send_list(gap_percent);
    check(rejected == DetCountWidth'(expect_dropped[buffer]),
          $sformatf("buffer %0d rejected %0d, expected %0d", buffer, rejected,
                    expect_dropped[buffer]));
  endtask

  function automatic bit fences_are(input logic [31:0] expected [FencesPerClient]);
    foreach (fences[f]) begin
      if (fences[f] != expected[f]) return 0;
    end
    return 1;
  endfunction

  // RUN BUFFER COPY
  // The count and fences leave from registers. They keep their values in the
  // cycle that the run buffer or its contents change, and follow in the next.
  task automatic select_run(input ovf_buffer_t buffer);
    logic [DetCountWidth-1:0] stored_before;
    logic [31:0]              fences_before [FencesPerClient];
    @(negedge clk);
    stored_before = stored;
    foreach (fences[f]) fences_before[f] = fences[f];
    run_buffer = buffer;
    #1;
    check(stored == stored_before && fences_are(fences_before),
          $sformatf("count or fences followed run buffer %0d in the cycle it was selected",
                    buffer));
    @(negedge clk);
  endtask

  // A read error or a clear empties the run buffer
  task automatic empty_run_buffer(input bit read_error);
    logic [DetCountWidth-1:0] stored_before;
    logic [31:0]              fences_before [FencesPerClient];
    logic [31:0]              empty [FencesPerClient];
    @(negedge clk);
    stored_before = stored;
    foreach (fences[f]) begin
      fences_before[f] = fences[f];
      empty[f] = Inf;
    end
    if (read_error) begin
      load_error = 1'b1;
    end else begin
      clear = ovf_buffer_mask_t'(1) << run_buffer;
    end
    @(negedge clk);
    load_error = 1'b0;
    clear      = '0;
    check(stored == stored_before && fences_are(fences_before),
          $sformatf("count or fences emptied with the run buffer (%s)",
                    read_error ? "read error" : "clear"));
    @(negedge clk);
    check(stored == '0 && fences_are(empty),
          $sformatf("count or fences not empty a cycle after the run buffer (%s)",
                    read_error ? "read error" : "clear"));
  endtask

  // Loads the list into the run buffer and checks in every cycle that the
  // count and fences are the store's of the cycle before. Every detection of
  // the list must be kept and the buffer must start empty. Second beats are
  // told apart by the dead_beef word that send_list puts into them.
  task automatic load_run_buffer();
    bit          loading;
    int          taken;
    int          taken_before;
    logic [31:0] range;
    logic [31:0] live [FencesPerClient];
    logic [31:0] live_before [FencesPerClient];
    int          watched;
    loading      = 1;
    taken        = 0;
    taken_before = 0;
    range        = '0;
    watched      = 0;
    foreach (live[f]) begin
      live[f]        = Inf;
      live_before[f] = Inf;
    end
    fork
      begin
        load_list(run_buffer, 0);
        loading = 0;
      end
      while (loading) begin
        @(negedge clk);
        check(32'(stored) == taken_before && fences_are(live_before),
              $sformatf("count %0d during the run buffer's load, expected %0d", stored,
                        taken_before));
        watched++;
        taken_before = taken;
        foreach (live[f]) live_before[f] = live[f];
        if (beat_valid && beat[63:32] == 32'hdead_beef) begin
          if (taken % FenceStride == 0) live[taken / FenceStride] = range;
          taken++;
        end else if (beat_valid) begin
          range = beat[31:0];
        end
      end
    join
    check(taken == list_range.size() && watched > 2 * taken,
          $sformatf("run buffer load took %0d of %0d detections in %0d cycles", taken,
                    list_range.size(), watched));
  endtask

  // Reads the whole buffer as the running frame's and checks count, fences and marks
  task automatic check_buffer(input ovf_buffer_t buffer);
    ovf_det_t data;
    select_run(buffer);
    foreach (expect_entry[buffer][k]) begin
      read_entry(k, data);
      check(data == expect_entry[buffer][k],
            $sformatf("buffer %0d entry %0d holds %h %h %h %0d, expected %h %h %h %0d", buffer, k,
                      data.range, data.azimuth, data.doppler, data.index,
                      expect_entry[buffer][k].range, expect_entry[buffer][k].azimuth,
                      expect_entry[buffer][k].doppler, expect_entry[buffer][k].index));
    end
    check(stored == DetCountWidth'(expect_entry[buffer].size()),
          $sformatf("buffer %0d stored %0d, expected %0d", buffer, stored,
                    expect_entry[buffer].size()));
    foreach (fences[f]) begin
      check(fences[f] == expect_fence[buffer][f],
            $sformatf("buffer %0d fence %0d is %h, expected %h", buffer, f, fences[f],
                      expect_fence[buffer][f]));
    end
    for (int block = 0; block * FenceStride < expect_entry[buffer].size(); block++) begin
      read_marks(block);
      for (int m = 0; m < MarksPerFence; m++) begin
        int position;
        position = block * FenceStride + m * MarkStride + MarkStride - 1;
        if (position < expect_entry[buffer].size()) begin
          check(marks[m] == expect_entry[buffer][position].range,
                $sformatf("buffer %0d mark %0d of block %0d is %h, expected %h", buffer, m,
                          block, marks[m], expect_entry[buffer][position].range));
        end
      end
    end
  endtask

  // Running frame reads one buffer back to back while the other one loads.
  // Every read must return the entry loaded before, and the count and
  // fences seen by the gate unit must not move. Mark reads come in about one
  // cycle in four and never in two cycles running, as GATE reads marks once
  // a step.
  bit reader_on;
  int reader_reads;
  int reader_mark_reads;

  task automatic read_beside_load(input ovf_buffer_t buffer);
    int          addr_pipe [ReadCycles + 1];
    bit          valid_pipe [ReadCycles + 1];
    int          block_pipe [ReadCycles + 1];
    bit          mark_pipe [ReadCycles + 1];
    logic [31:0] fence0;
    int          count;
    select_run(buffer);
    count  = expect_entry[buffer].size();
    fence0 = fences[0];
    foreach (valid_pipe[i]) valid_pipe[i] = 0;
    foreach (mark_pipe[i]) mark_pipe[i] = 0;
    while (reader_on) begin
      int addr;
      int block;
      bit mark_read;
      addr = (count > 0) ? int'($urandom_range(count - 1)) : 0;
      block = (count > 0) ? int'($urandom_range((count - 1) / FenceStride)) : 0;
      mark_read = count > 0 && !mark_pipe[0] && $urandom_range(2) == 0;
      rd_en      <= count > 0;
      rd_addr    <= DetWidth'(addr);
      mark_rd_en <= mark_read;
      mark_block <= FenceIndexWidth'(block);
      for (int i = ReadCycles; i > 0; i--) begin
        addr_pipe[i]  = addr_pipe[i-1];
        valid_pipe[i] = valid_pipe[i-1];
        block_pipe[i] = block_pipe[i-1];
        mark_pipe[i]  = mark_pipe[i-1];
      end
      addr_pipe[0]  = addr;
      valid_pipe[0] = count > 0;
      block_pipe[0] = block;
      mark_pipe[0]  = mark_read;
      @(posedge clk);
      if (valid_pipe[ReadCycles]) begin
        reader_reads++;
        check(rd_data == expect_entry[buffer][addr_pipe[ReadCycles]],
              $sformatf("buffer %0d entry %0d changed during the other load", buffer,
                        addr_pipe[ReadCycles]));
      end
      if (mark_pipe[ReadCycles]) begin
        reader_mark_reads++;
        for (int m = 0; m < MarksPerFence; m++) begin
          int position;
          position = block_pipe[ReadCycles] * FenceStride + m * MarkStride + MarkStride - 1;
          if (position < count) begin
            check(marks[m] == expect_entry[buffer][position].range,
                  $sformatf("buffer %0d mark %0d of block %0d changed during the other load",
                            buffer, m, block_pipe[ReadCycles]));
          end
        end
      end
      check(stored == DetCountWidth'(count) && fences[0] == fence0,
            $sformatf("buffer %0d count or fence moved during the other load", buffer));
    end
    rd_en      <= 1'b0;
    mark_rd_en <= 1'b0;
    @(posedge clk);
  endtask

  task automatic rising_list(int count, real first, logic [31:0] doppler);
    clear_list();
    for (int i = 0; i < count; i++) push(f32(first + 0.5 * i), 32'h3e80_0000, doppler, 1);
  endtask

  initial begin
    errors      = 0;
    cycle       = 0;
    done        = 1'b0;
    rst_n       = 1'b0;
    clear       = '0;
    r_min       = 32'h3f80_0000;   // 1.0
    r_max       = 32'h4348_0000;   // 200.0
    load_start  = 1'b0;
    load_buffer = '0;
    run_buffer  = '0;
    beat_valid  = 1'b0;
    beat        = '0;
    load_error  = 1'b0;
    rd_en       = 1'b0;
    mark_rd_en  = 1'b0;
    mark_block  = '0;
    rd_addr     = '0;
    reader_on   = 0;
    reader_reads = 0;
    reader_mark_reads = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // REJECTION RULES
    push(32'h4000_0000, 32'h0000_0000, 32'h3f80_0000, 1);   // 2.0
    push(32'h3f00_0000, 32'h0000_0000, 32'h0000_0000, 0);   // 0.5 below r_min
    push(32'h3f80_0000, 32'h0000_0000, 32'h0000_0000, 0);   // 1.0 below last stored
    push(32'h4000_0000, Pi,            32'h0000_0000, 1);   // azimuth exactly pi
    push(32'h4000_0000, Pi + 1,        32'h0000_0000, 0);   // azimuth above pi
    push(32'h4040_0000, Pi | 32'h8000_0000, 32'hc120_0000, 1);  // azimuth -pi
    push(32'h4040_0000, 32'h0000_0000, Nan,           0);   // NaN Doppler
    push(Nan,           32'h0000_0000, 32'h0000_0000, 0);   // NaN range
    push(32'h4040_0000, Inf,           32'h0000_0000, 0);   // infinite azimuth
    push(32'h4348_0000, 32'h0000_0000, 32'h0000_0000, 1);   // 200.0 at r_max
    push(32'h4348_0001, 32'h0000_0000, 32'h0000_0000, 0);   // just above r_max
    load_list(0, 0);
    check_buffer(0);

    // FENCES OVER A FULL LIST, RANDOM GAPS
    // The list is 40 longer than the buffer and no longer than the list
    // index allows. Its first 100 entries hold the out-of-order ones, so the
    // buffer fills at every size.
    clear_list();
    begin
      real value;
      value = 1.5;
      for (int i = 0; i < Detections + 40 && i < (1 << DetWidth); i++) begin
        if (i % 7 == 3 && i < 100) begin
          push(f32(value - 1.0), 32'h0, 32'h0, 0);   // out of order
        end else begin
          push(f32(value), 32'h3e80_0000, f32(real'(i)), 1);
        end
        if (i % 5 == 0) value += 0.5;
      end
    end
    // The buffer holds Detections, later detections are counted as rejected
    begin
      int kept;
      kept = 0;
      for (int i = 0; i < list_range.size(); i++) begin
        if (list_keep[i]) begin
          kept++;
          if (kept > Detections) list_keep[i] = 0;
        end
      end
      check(kept > Detections, $sformatf("the full list keeps only %0d", kept));
    end
    load_list(1, 30);
    check_buffer(1);
    check_buffer(0);

    // NEXT LIST LOADS WHILE THE RUNNING ONE IS READ
    // Each buffer checks the range limits of its own frame: the list loaded
    // into buffer 0 keeps 1.0 to 20.0, the one into buffer 1 keeps 10.0 to
    // 150.0 of the same ranges.
    r_min = 32'h3f80_0000;   // 1.0
    r_max = 32'h41a0_0000;   // 20.0
    rising_list(80, 2.0, 32'hc040_0000);
    foreach (list_range[i]) list_keep[i] = (2.0 + 0.5 * i) <= 20.0;
    load_list(0, 20);
    for (int round = 0; round < 2; round++) begin
      ovf_buffer_t running;
      ovf_buffer_t loading;
      running = ovf_buffer_t'(round);
      loading = !running;
      r_min = round == 0 ? 32'h4120_0000 : 32'h3f80_0000;   // 10.0 or 1.0
      r_max = round == 0 ? 32'h4316_0000 : 32'h4248_0000;   // 150.0 or 50.0
      rising_list(200, 2.0 + round, f32(-1.0 - round));
      foreach (list_range[i]) begin
        real range;
        range = 2.0 + round + 0.5 * i;
        list_keep[i] = round == 0 ? (range >= 10.0 && range <= 150.0) : (range <= 50.0);
      end
      reader_on = 1;
      fork
        read_beside_load(running);
        begin
          load_list(loading, 25);
          reader_on = 0;
        end
      join
      check_buffer(loading);
      check_buffer(running);
    end
    check(reader_reads > 200, $sformatf("only %0d reads beside the loads", reader_reads));
    check(reader_mark_reads > 50,
          $sformatf("only %0d mark reads beside the loads", reader_mark_reads));
    $display("two buffers: %0d reads and %0d mark reads of the running buffer beside the other load",
             reader_reads, reader_mark_reads);

    // READ ERROR MARKS ONE LIST REJECTED
    // The error in the list of buffer 1 leaves buffer 0 as it was.
    r_min = 32'h3f80_0000;
    r_max = 32'h4348_0000;
    rising_list(10, 2.0, 32'h0);
    load_list(1, 0);
    @(posedge clk);
    load_error <= 1'b1;
    @(posedge clk);
    load_error <= 1'b0;
    @(posedge clk);
    expect_empty(1);
    check_buffer(1);
    check_buffer(0);

    // CLEAR OF ONE BUFFER, THEN OF BOTH
    rising_list(40, 2.0, 32'h0);
    load_list(1, 10);
    check_buffer(1);
    clear <= 2'b01;
    @(posedge clk);
    clear <= '0;
    @(posedge clk);
    expect_empty(0);
    check_buffer(0);
    check_buffer(1);
    clear <= '1;
    @(posedge clk);
    clear <= '0;
    @(posedge clk);
    expect_empty(1);
    check_buffer(1);
    check_buffer(0);

    // RUN BUFFER'S OWN CHANGES
    // A frame's list may load into the run buffer before the frame uses it,
    // and the buffer empties on a read error and on a clear.
    select_run(1);
    rising_list(70, 2.0, 32'h0);
    load_run_buffer();
    check_buffer(1);
    empty_run_buffer(1'b1);
    expect_empty(1);
    check_buffer(1);
    rising_list(70, 5.0, 32'h0);
    load_run_buffer();
    check_buffer(1);
    empty_run_buffer(1'b0);
    expect_empty(1);
    check_buffer(1);
    check_buffer(0);

    finish_test();
  end

endmodule
