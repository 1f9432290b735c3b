// Smoke testbench of the range-Doppler AXI manager against the AXI memory model.
module tb_rdp_axi;
  import ovf_rdp_pkg::*, ovf_bus_pkg::*;

  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned ErrorLines = 20;
  localparam logic [AddrWidth-1:0] ReadBase = 40'h00_0001_0000;
  localparam int unsigned ReadWords = 16384;  // preloaded 128 KB
  localparam logic [AddrWidth-1:0] WriteBase[NumStreams] = '{
      40'h00_0010_0000,
      40'h00_0020_0000,
      40'h00_0030_0000
  };
  localparam logic [AddrWidth-1:0] ErrorPage = 40'h00_0008_0000;  // answers with errors

  typedef struct {
    logic [AddrWidth-1:0] addr;
    int unsigned          beats;
    logic [1:0]           kind;
  } seg_t;

  typedef struct {
    int unsigned          stream;
    logic [AddrWidth-1:0] addr;
    int unsigned          beats;
  } burst_t;

  logic clk;
  logic rst_n;

  // Queues and counters are updated with blocking assignments on the clock
  /* verilator lint_off BLKSEQ */

  `include "ovf_tb_unit_common.svh"

  // DUT AND MEMORY
  ovf_axi_req_t                    axi_req;
  ovf_axi_rsp_t                    axi_rsp;
  ovf_axi_req_t                    mem_req;
  ovf_axi_rsp_t                    mem_rsp;
  logic                            w_block;  // holds WREADY low between model and DUT
  logic                            clear;
  logic                            stop;
  rdp_window_t                     window;
  logic                            rd_seg_valid;
  rdp_segment_t                    rd_seg;
  logic                            rd_seg_ready;
  logic                            rd_beat_valid;
  rdp_read_beat_t                  rd_beat;
  logic                            rd_beat_ready;
  logic           [NumStreams-1:0] wr_seg_valid;
  rdp_segment_t                    wr_seg                                             [NumStreams];
  logic           [NumStreams-1:0] wr_seg_ready;
  logic           [NumStreams-1:0] wr_beat_valid;
  logic           [          63:0] wr_beat                                            [NumStreams];
  logic           [NumStreams-1:0] wr_beat_ready;
  rdp_bus_error_t                  error;
  logic                            rd_idle;
  logic                            wr_idle;

  ovf_rdp_axi u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .clear_i        (clear),
    .stop_i         (stop),
    .window_i       (window),
    .axi_req_o      (axi_req),
    .axi_rsp_i      (axi_rsp),
    .rd_seg_valid_i (rd_seg_valid),
    .rd_seg_i       (rd_seg),
    .rd_seg_ready_o (rd_seg_ready),
    .rd_beat_valid_o(rd_beat_valid),
    .rd_beat_o      (rd_beat),
    .rd_beat_ready_i(rd_beat_ready),
    .wr_seg_valid_i (wr_seg_valid),
    .wr_seg_i       (wr_seg),
    .wr_seg_ready_o (wr_seg_ready),
    .wr_beat_valid_i(wr_beat_valid),
    .wr_beat_i      (wr_beat),
    .wr_beat_ready_o(wr_beat_ready),
    .error_o        (error),
    .rd_idle_o      (rd_idle),
    .wr_idle_o      (wr_idle)
  );

  always_comb begin
    mem_req = axi_req;
    mem_req.w_valid = axi_req.w_valid && !w_block;
    axi_rsp = mem_rsp;
    axi_rsp.w_ready = mem_rsp.w_ready && !w_block;
  end

  ovf_tb_axi_mem u_mem (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (mem_req),
    .rsp_o (mem_rsp)
  );

  function automatic logic [63:0] pattern(input int unsigned stream,
                                          input logic [AddrWidth-1:0] addr);
    return {8'(stream + 8'h5a), addr ^ 40'h00_a5a5_5a5a, 16'(addr[18:3] * 16'h9e37)};
  endfunction

  // STIMULUS STATE
  seg_t rd_todo[$];
  seg_t ar_expect[$];
  rdp_read_beat_t rd_expect[$];
  seg_t wr_todo[NumStreams][$];
  seg_t beat_todo[NumStreams][$];
  seg_t aw_expect[NumStreams][$];
  burst_t w_order[$];
  int unsigned beat_index[NumStreams];
  int unsigned rd_ready_percent;
  int unsigned beat_percent[NumStreams];
  bit beat_hold[NumStreams];
  bit checking;  // data checks, off once an error or a stop drops data
  bit random_w_block;

  // Counters and measurements
  longint unsigned pushed[NumStreams];  // beats handed to the DUT
  longint unsigned aw_beats[NumStreams];  // beats of the AWs of each stream
  longint unsigned aw_count[NumStreams];
  longint unsigned rd_beats_out;
  longint unsigned w_beats;
  longint unsigned w_zero_beats;
  longint unsigned aw_total_beats;
  longint unsigned b_count;
  longint unsigned aw_handshakes;
  longint unsigned ar_handshakes;
  longint unsigned in_flight;
  longint unsigned in_flight_max;
  longint unsigned page_cuts;  // bursts cut short by a 4 KB boundary
  longint unsigned w_blocked;  // cycles of a W beat held by a WREADY-low run
  longint unsigned producer_waits[NumStreams];
  longint unsigned producer_offers[NumStreams];
  longint unsigned aw_base;  // AW handshakes before the phase
  longint unsigned last_rd_cycle;
  longint unsigned last_w_cycle;
  bit error_seen;
  bit old_w_beat;  // a W beat with strobes was offered when the error came

  // DRIVERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_seg_valid  <= 1'b0;
      rd_beat_ready <= 1'b0;
      wr_seg_valid  <= '0;
      wr_beat_valid <= '0;
    end else begin
      // read segments
      if (rd_seg_valid && rd_seg_ready) begin
        seg_t seg;
        seg = rd_todo.pop_front();
        ar_expect.push_back(seg);
        for (int unsigned k = 0; k < seg.beats; k++) begin
          rdp_read_beat_t beat;
          beat.data = u_mem.read_word(64'(seg.addr + AddrWidth'(8 * k)));
          beat.kind = seg.kind;
          rd_expect.push_back(beat);
        end
      end
      if (!rd_seg_valid || rd_seg_ready) begin
        rd_seg_valid <= rd_todo.size() != 0 && ($urandom % 4 != 0);
        if (rd_todo.size() != 0) begin
          rd_seg <= '{
              addr: rd_todo[0].addr,
              beats: SegBeatWidth'(rd_todo[0].beats),
              kind: rd_todo[0].kind
          };
        end
      end

      // read consumer
      rd_beat_ready <= ($urandom % 100) < rd_ready_percent;

      for (int unsigned s = 0; s < NumStreams; s++) begin
        // write segments
        if (wr_seg_valid[s] && wr_seg_ready[s]) begin
          aw_expect[s].push_back(wr_todo[s].pop_front());
        end
        if (!wr_seg_valid[s] || wr_seg_ready[s]) begin
          wr_seg_valid[s] <= wr_todo[s].size() != 0 && ($urandom % 4 != 0);
          if (wr_todo[s].size() != 0) begin
            wr_seg[s] <= '{
                addr: wr_todo[s][0].addr,
                beats: SegBeatWidth'(wr_todo[s][0].beats),
                kind: 2'd0
            };
          end
        end

        // write beats
        if (wr_beat_valid[s]) begin
          producer_offers[s]++;
          if (!wr_beat_ready[s]) producer_waits[s]++;
        end
        if (wr_beat_valid[s] && wr_beat_ready[s]) begin
          pushed[s]++;
          beat_index[s]++;
          if (beat_index[s] == beat_todo[s][0].beats) begin
            void'(beat_todo[s].pop_front());
            beat_index[s] = 0;
          end
        end
        if (!wr_beat_valid[s] || wr_beat_ready[s]) begin
          wr_beat_valid[s] <= beat_todo[s].size() != 0 && !beat_hold[s]
                           && ($urandom % 100) < beat_percent[s];
          if (beat_todo[s].size() != 0) begin
            wr_beat[s] <= pattern(s, beat_todo[s][0].addr + AddrWidth'(8 * beat_index[s]));
          end
        end
      end
    end
  end

  // Long WREADY-low runs
  initial begin
    w_block = 1'b0;
    forever begin
      repeat (50 + $urandom % 300) @(posedge clk);
      if (random_w_block) begin
        w_block <= 1'b1;
        repeat (100 + $urandom % 400) @(posedge clk);
        w_block <= 1'b0;
      end
    end
  end

  // MONITORS
  function automatic int unsigned split_beats(input logic [8:0] offset, input int unsigned left);
    int unsigned room;
    room = 512 - int'(offset);
    return (left < 16 && left < room) ? left : (room < 16 ? room : 16);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // no new burst once an error is reported
      if ((error.valid || stop) && !error_seen) begin
        error_seen = 1'b1;
        old_w_beat = axi_req.w_valid && axi_req.w.strb != '0;
      end

      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        int unsigned beats;
        ar_handshakes++;
        beats = int'(axi_req.ar.len) + 1;
        in_flight += 64'(beats);
        if (beats < 16 && beats < ar_expect[0].beats) page_cuts++;
        if (ar_expect.size() == 0) begin
          fail("AR without a read segment");
        end else begin
          if (axi_req.ar.addr != ar_expect[0].addr || beats != split_beats(
                  ar_expect[0].addr[11:3], ar_expect[0].beats
              )) begin
            fail($sformatf(
                 "AR %h len %0d, expected %h with %0d beats",
                 axi_req.ar.addr,
                 axi_req.ar.len,
                 ar_expect[0].addr,
                 split_beats(
                     ar_expect[0].addr[11:3], ar_expect[0].beats
                 )
                 ));
          end
          ar_expect[0].addr += AddrWidth'(8 * beats);
          ar_expect[0].beats -= beats;
          if (ar_expect[0].beats == 0) void'(ar_expect.pop_front());
        end
        if (axi_req.ar.id != '0 || axi_req.ar.burst != AxiBurstIncr || axi_req.ar.size != AxiSize64)
          fail("AR attributes");
        if (int'(axi_req.ar.addr[11:3]) + beats > 512) fail("AR crosses 4 KB");
        if (axi_req.ar.addr < window.base || axi_req.ar.addr > window.limit)
          fail("AR outside the window");
      end

      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        int unsigned beats;
        int stream;
        aw_handshakes++;
        beats = int'(axi_req.aw.len) + 1;
        aw_total_beats += 64'(beats);
        stream = -1;
        for (int unsigned s = 0; s < NumStreams; s++) begin
          if (aw_expect[s].size() != 0 && aw_expect[s][0].addr == axi_req.aw.addr) stream = s;
        end
        if (stream < 0) begin
          fail($sformatf("AW %h matches no stream", axi_req.aw.addr));
        end else begin
          if (beats != split_beats(aw_expect[stream][0].addr[11:3], aw_expect[stream][0].beats))
            fail($sformatf("AW %h has %0d beats", axi_req.aw.addr, beats));
          aw_beats[stream] += 64'(beats);
          if (beats < 16 && beats < aw_expect[stream][0].beats) page_cuts++;
          aw_count[stream]++;
          // every beat of this burst and the earlier ones was handed over
          if (pushed[stream] < aw_beats[stream])
            fail($sformatf("AW %h issued before its beats were held", axi_req.aw.addr));
          w_order.push_back('{stream: stream, addr: axi_req.aw.addr, beats: beats});
          aw_expect[stream][0].addr += AddrWidth'(8 * beats);
          aw_expect[stream][0].beats -= beats;
          if (aw_expect[stream][0].beats == 0) void'(aw_expect[stream].pop_front());
        end
        if (axi_req.aw.id != '0 || axi_req.aw.burst != AxiBurstIncr || axi_req.aw.size != AxiSize64)
          fail("AW attributes");
        if (int'(axi_req.aw.addr[11:3]) + beats > 512) fail("AW crosses 4 KB");
        if (axi_req.aw.addr < window.base || axi_req.aw.addr > window.limit)
          fail("AW outside the window");
      end

      if (axi_req.w_valid && axi_rsp.w_ready) begin
        w_beats++;
        last_w_cycle = cycle;
        if (axi_req.w.strb == '0) begin
          w_zero_beats++;
        end else if (axi_req.w.strb != '1) begin
          fail("partial WSTRB");
        end else if (error_seen) begin
          if (old_w_beat) old_w_beat = 1'b0;
          else fail("W beat with strobes after the error");
        end
        if (w_order.size() == 0) begin
          fail("W beat before its AW");
        end else begin
          if (checking && axi_req.w.strb != '0 && axi_req.w.data != pattern(
                  w_order[0].stream, w_order[0].addr
              ))
            fail($sformatf("W data at %h", w_order[0].addr));
          if (axi_req.w.last != (w_order[0].beats == 1)) fail("WLAST misplaced");
          w_order[0].addr += 8;
          w_order[0].beats--;
          if (w_order[0].beats == 0) void'(w_order.pop_front());
        end
      end

      if (axi_rsp.b_valid && axi_req.b_ready) b_count++;
      if (axi_req.w_valid && w_block) w_blocked++;

      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (in_flight == 0) fail("R beat without an AR");
        else in_flight--;
      end
      if (in_flight > in_flight_max) in_flight_max = in_flight;

      if (rd_beat_valid && rd_beat_ready) begin
        rd_beats_out++;
        last_rd_cycle = cycle;
        if (checking) begin
          if (rd_expect.size() == 0) begin
            fail("read beat not expected");
          end else begin
            if (rd_beat != rd_expect[0])
              fail($sformatf(
                   "read beat %h kind %0d, expected %h kind %0d",
                   rd_beat.data,
                   rd_beat.kind,
                   rd_expect[0].data,
                   rd_expect[0].kind
                   ));
            void'(rd_expect.pop_front());
          end
        end
      end
    end
  end

  // Bus outputs low in reset, response readies high out of it. The check
  // starts after the first edge, as a reset that starts low has no edge.
  always @(negedge clk) begin
    if (!rst_n && cycle != 0 && (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid || axi_req.r_ready
                   || axi_req.b_ready))
      fail("bus valid or ready high in reset");
    if (rst_n && !(axi_req.r_ready && axi_req.b_ready)) fail("RREADY or BREADY low");
  end

  // PHASE HELPERS
  task automatic reset_counts();
    rd_beats_out = 0;
    w_beats = 0;
    w_zero_beats = 0;
    aw_total_beats = 0;
    b_count = 0;
    in_flight_max = 0;
    page_cuts = 0;
    w_blocked = 0;
    aw_base = aw_handshakes;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      producer_waits[s]  = 0;
      producer_offers[s] = 0;
    end
  endtask

  function automatic bit queues_empty();
    bit empty;
    empty = rd_todo.size() == 0 && !rd_seg_valid && (rd_expect.size() == 0 || !checking);
    for (int unsigned s = 0; s < NumStreams; s++) begin
      empty &= wr_todo[s].size() == 0 && beat_todo[s].size() == 0 && !wr_seg_valid[s]
            && !wr_beat_valid[s];
    end
    return empty;
  endfunction

  task automatic wait_done(input string what, input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!(queues_empty() && rd_idle && wr_idle && b_count == aw_handshakes - aw_base)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail(
            $sformatf(
            "%s: not idle after %0d cycles (rd_idle %0b wr_idle %0b)", what, limit, rd_idle, wr_idle
            ));
        return;
      end
    end
    @(posedge clk);
  endtask

  function automatic logic [AddrWidth-1:0] bytes(input int unsigned count);
    return AddrWidth'(count);
  endfunction

  // Random read segments, one in four starting just below a 4 KB boundary
  function automatic seg_t random_seg(input logic [AddrWidth-1:0] base,
                                      input int unsigned span_beats, input int unsigned max_beats);
    seg_t seg;
    seg.beats = 1 + $urandom % max_beats;
    seg.addr  = base + bytes(8 * ($urandom % (span_beats - seg.beats)));
    if ($urandom % 4 == 0) begin
      seg.addr = (seg.addr | 40'hfff) - bytes(8 * ($urandom % 24)) - 40'd7;
    end
    seg.kind = 2'($urandom % 3);
    return seg;
  endfunction

  task automatic add_writes(input logic [1:0] stream, input seg_t seg);
    wr_todo[stream].push_back(seg);
    beat_todo[stream].push_back(seg);
  endtask

  task automatic check_written(input seg_t segs[$], input int unsigned stream);
    foreach (segs[i]) begin
      for (int unsigned k = 0; k < segs[i].beats; k++) begin
        logic [AddrWidth-1:0] addr;
        addr = segs[i].addr + AddrWidth'(8 * k);
        if (u_mem.read_word(64'(addr)) != pattern(stream, addr)) begin
          fail($sformatf("memory at %h not written by stream %0d", addr, stream));
          return;
        end
      end
    end
  endtask

  task automatic clear_engine();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    stop = 1'b0;
    checking = 1'b1;
    error_seen = 1'b0;
    rd_expect.delete();
    ar_expect.delete();
    w_order.delete();
    for (int unsigned s = 0; s < NumStreams; s++) begin
      aw_expect[s].delete();
      pushed[s] = aw_beats[s];
    end
    if (error.valid) fail("error not cleared");
  endtask

  // TEST
  seg_t written[NumStreams][$];

  initial begin
    int unsigned     seed;
    longint unsigned aw_base_power;
    longint unsigned start;
    longint unsigned cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    void'($urandom(seed));
    rst_n = 1'b0;
    clear = 1'b0;
    stop = 1'b0;
    random_w_block = 1'b0;
    checking = 1'b1;
    error_seen = 1'b0;
    rd_ready_percent = 100;
    window = '{base: '0, limit: '1};
    for (int unsigned s = 0; s < NumStreams; s++) begin
      beat_index[s] = 0;
      beat_percent[s] = 100;
      beat_hold[s] = 1'b0;
      pushed[s] = 0;
      aw_beats[s] = 0;
      aw_count[s] = 0;
    end
    ar_handshakes = 0;
    aw_handshakes = 0;
    in_flight = 0;
    reset_counts();
    for (int unsigned i = 0; i < ReadWords; i++) begin
      u_mem.write_word(64'(ReadBase + AddrWidth'(8 * i)), pattern(7, ReadBase + AddrWidth'(8 * i)));
    end
    u_mem.set_seed(64'(seed));
    u_mem.set_latency(20, 60);
    u_mem.set_stall(20);
    // Odd seeds hold AWREADY until the write data is offered
    u_mem.aw_waits_for_w = seed[0];
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // READ RATE: chirp-like 128-beat segments, then 4-beat tile segments
    for (int unsigned i = 0; i < 64; i++) begin
      rd_todo.push_back('{addr: ReadBase + bytes(1024 * i + 8 * (i % 3)), beats: 128, kind: 2'd1
                        });
    end
    reset_counts();
    start = cycle;
    wait_done("read rate, long segments", 50_000);
    cycles = last_rd_cycle - start;
    $display(
        "read, 128-beat segments: %0d beats in %0d cycles, %.3f beats/cycle, max %0d in flight",
        rd_beats_out, cycles, real'(rd_beats_out) / real'(cycles), in_flight_max);
    for (int unsigned i = 0; i < 1024; i++) begin
      rd_todo.push_back('{addr: ReadBase + AddrWidth'(32 * i), beats: 4, kind: 2'd2});
    end
    reset_counts();
    start = cycle;
    wait_done("read rate, tile segments", 50_000);
    cycles = last_rd_cycle - start;
    $display("read, 4-beat segments: %0d beats in %0d cycles, %.3f beats/cycle, max %0d in flight",
             rd_beats_out, cycles, real'(rd_beats_out) / real'(cycles), in_flight_max);

    // WRITE RATE: all three streams always valid
    for (int unsigned s = 0; s < NumStreams; s++) written[s].delete();
    for (int unsigned i = 0; i < 48; i++) begin
      seg_t seg;
      seg = '{addr: WriteBase[0] + AddrWidth'(512 * i), beats: 64, kind: 2'd0};
      add_writes(0, seg);
      written[0].push_back(seg);
      if (i % 8 == 0) begin
        seg = '{addr: WriteBase[1] + AddrWidth'(512 * i), beats: 512, kind: 2'd0};
        add_writes(1, seg);
        written[1].push_back(seg);
      end
      seg = '{addr: WriteBase[2] + AddrWidth'(128 * i), beats: 16, kind: 2'd0};
      add_writes(2, seg);
      written[2].push_back(seg);
    end
    reset_counts();
    start = cycle;
    wait_done("write rate", 50_000);
    cycles = last_w_cycle - start;
    $display("write, streams always valid: %0d W beats in %0d cycles, %.3f beats/cycle", w_beats,
             cycles, real'(w_beats) / real'(cycles));
    for (int unsigned s = 0; s < NumStreams; s++) check_written(written[s], s);

    // ENGINE LOAD: reads taken at 0.5, cube offered at 0.5 and power at 0.25 beats a cycle
    for (int unsigned s = 0; s < NumStreams; s++) written[s].delete();
    for (int unsigned i = 0; i < 64; i++) begin
      seg_t seg;
      rd_todo.push_back('{addr: ReadBase + AddrWidth'(64 * i), beats: 4, kind: 2'd2});
      seg = '{addr: WriteBase[0] + AddrWidth'(512 * i + 4096 * 16), beats: 64, kind: 2'd0};
      add_writes(0, seg);
      written[0].push_back(seg);
      if (i % 2 == 0) begin
        seg = '{addr: WriteBase[1] + AddrWidth'(512 * i + 4096 * 16), beats: 64, kind: 2'd0};
        add_writes(1, seg);
        written[1].push_back(seg);
      end
    end
    for (int unsigned i = 64; i < 64 * 16; i++) begin
      rd_todo.push_back('{addr: ReadBase + bytes(32 * (i % 1024)), beats: 4, kind: 2'd2});
    end
    rd_ready_percent = 50;
    beat_percent[0]  = 50;
    beat_percent[1]  = 25;
    reset_counts();
    start = cycle;
    wait_done("engine load", 100_000);
    $display("engine load: reads %.3f beats/cycle over %0d cycles, writes %.3f over %0d",
             real'(rd_beats_out) / real'(last_rd_cycle - start), last_rd_cycle - start,
             real'(w_beats) / real'(last_w_cycle - start), last_w_cycle - start);
    for (int unsigned s = 0; s < 2; s++) begin
      $display("  stream %0d waited in %0d of %0d offered cycles", s, producer_waits[s],
               producer_offers[s]);
    end
    for (int unsigned s = 0; s < NumStreams; s++) check_written(written[s], s);

    // RANDOM TRAFFIC WITH LONG WREADY-LOW RUNS AND A STALLED STREAM
    for (int unsigned s = 0; s < NumStreams; s++) written[s].delete();
    random_w_block = 1'b1;
    rd_ready_percent = 70;
    beat_percent = '{60, 30, 20};
    for (int unsigned i = 0; i < 60; i++) begin
      rd_todo.push_back(random_seg(ReadBase, ReadWords, 300));
    end
    // The power stream gets a segment and then stops sending beats
    begin
      seg_t seg;
      seg = '{addr: WriteBase[1] + 40'h3_0000 - 8 * 5, beats: 64, kind: 2'd0};
      add_writes(1, seg);
      written[1].push_back(seg);
    end
    for (int unsigned i = 0; i < 30; i++) begin
      seg_t seg;
      seg = '{
          addr: WriteBase[0] + bytes(2048 * i + 8 * ($urandom % 64)),
          beats: 1 + $urandom % 200,
          kind: 2'd0
      };
      add_writes(0, seg);
      written[0].push_back(seg);
      seg = '{
          addr: WriteBase[2] + bytes(2048 * i + 8 * ($urandom % 256) + 2040),
          beats: 1 + $urandom % 40,
          kind: 2'd0
      };
      add_writes(2, seg);
      written[2].push_back(seg);
    end
    reset_counts();
    aw_base_power = aw_beats[1];
    wait (pushed[1] - aw_base_power >= 20);
    beat_hold[1] = 1'b1;
    begin
      int unsigned waited;
      waited = 0;
      while (wr_todo[0].size() != 0 || beat_todo[0].size() != 0 || beat_todo[2].size() != 0
             || aw_expect[0].size() != 0 || aw_expect[2].size() != 0) begin
        @(posedge clk);
        waited++;
        if (waited > 200_000) begin
          fail("cube and record streams blocked behind the stalled power stream");
          break;
        end
      end
      if (aw_expect[1].size() == 0) fail("the power stream was not stalled");
      $display("stalled power stream: cube and records done in %0d cycles, power held at %0d beats",
               waited, aw_beats[1] - aw_base_power);
    end
    beat_hold[1] = 1'b0;
    wait_done("random traffic", 200_000);
    random_w_block = 1'b0;
    $display("random traffic: %0d bursts cut at 4 KB, W held %0d cycles by WREADY-low runs",
             page_cuts, w_blocked);
    for (int unsigned s = 0; s < NumStreams; s++) check_written(written[s], s);
    if (w_zero_beats != 0) fail("WSTRB zero without an error");

    // WRITE ERROR: SLVERR on a page of the cube stream
    u_mem.add_error(64'(WriteBase[0] + ErrorPage), 64'(WriteBase[0] + ErrorPage) + 64'hfff, 1'b0,
                    1'b1, AxiRespSlverr);
    random_w_block   = 1'b1;
    rd_ready_percent = 80;
    for (int unsigned i = 0; i < 40; i++) rd_todo.push_back(random_seg(ReadBase, ReadWords, 200));
    for (int unsigned i = 0; i < 24; i++) begin
      add_writes(0,
                 '{
                     addr: WriteBase[0] + ErrorPage - 40'h4000 + AddrWidth'(1024 * i),
                     beats: 128,
                     kind: 2'd0
                 });
      add_writes(1, '{addr: WriteBase[1] + AddrWidth'(1024 * i), beats: 100, kind: 2'd0});
    end
    reset_counts();
    wait (error.valid);
    checking = 1'b0;
    if (!error.write || error.local_refusal || error.resp != AxiRespSlverr)
      fail($sformatf("write error reported as %p", error));
    wait_for_drain("write error");
    $display("write error: %0d W beats after the error carried WSTRB zero", w_zero_beats);
    if (w_zero_beats == 0) fail("no WSTRB-zero beat after the write error");
    clear_engine();
    random_w_block = 1'b0;

    // READ ERROR: DECERR on a read page
    u_mem.add_error(64'(ReadBase + 40'h2_4000), 64'(ReadBase + 40'h2_4fff), 1'b1, 1'b0,
                    AxiRespDecerr);
    for (int unsigned i = 0; i < 64; i++) begin
      rd_todo.push_back('{addr: ReadBase + 40'h2_0000 + AddrWidth'(512 * i), beats: 64,
                        kind: 2'd1});
    end
    add_writes(2, '{addr: WriteBase[2], beats: 200, kind: 2'd0});
    reset_counts();
    wait (error.valid);
    checking = 1'b0;
    if (error.write || error.local_refusal || error.resp != AxiRespDecerr)
      fail($sformatf("read error reported as %p", error));
    wait_for_drain("read error");
    clear_engine();

    // REFUSAL: a write segment running past the window limit
    window = '{base: WriteBase[2], limit: WriteBase[2] + 40'h1fff};
    add_writes(2, '{addr: WriteBase[2] + 40'h1f00, beats: 64, kind: 2'd0});
    reset_counts();
    wait (error.valid);
    checking = 1'b0;
    if (!error.write || !error.local_refusal) fail($sformatf("refusal reported as %p", error));
    wait_for_drain("write refusal");
    clear_engine();
    rd_todo.push_back('{addr: ReadBase - 40'h10, beats: 8, kind: 2'd0});
    wait (error.valid);
    checking = 1'b0;
    if (error.write || !error.local_refusal) fail($sformatf("read refusal reported as %p", error));
    wait_for_drain("read refusal");
    clear_engine();
    window = '{base: '0, limit: '1};

    // STOP: no error, the read consumer stalls, the manager still goes idle
    for (int unsigned i = 0; i < 32; i++) rd_todo.push_back(random_seg(ReadBase, ReadWords, 200));
    for (int unsigned i = 0; i < 16; i++) begin
      add_writes(0, '{addr: WriteBase[0] + AddrWidth'(1024 * i), beats: 100, kind: 2'd0});
    end
    rd_ready_percent = 30;
    repeat (300) @(posedge clk);
    stop <= 1'b1;
    rd_ready_percent = 0;
    checking = 1'b0;
    wait_for_drain("stop");
    if (error.valid) fail("stop reported an error");
    if (!rd_beat_valid) fail("no read beat left waiting at the stop");
    clear_engine();
    @(posedge clk);
    if (rd_beat_valid) fail("read beat offered after the clear");
    rd_ready_percent = 80;

    // CLEAN RUN AFTER THE ABORTS
    for (int unsigned s = 0; s < NumStreams; s++) written[s].delete();
    for (int unsigned i = 0; i < 20; i++) begin
      seg_t seg;
      rd_todo.push_back(random_seg(ReadBase, ReadWords, 100));
      seg = '{
          addr: WriteBase[i%3] + 40'h2_0000 + AddrWidth'(4096 * i) - 40'd40,
          beats: 20 + i,
          kind: 2'd0
      };
      add_writes(2'(i % 3), seg);
      written[i%3].push_back(seg);
    end
    reset_counts();
    wait_done("clean run", 50_000);
    for (int unsigned s = 0; s < NumStreams; s++) check_written(written[s], s);

    if (u_mem.errors != 0) fail($sformatf("memory model: %s", u_mem.last_error));
    finish_test();
  end

  // After an abort the segments and beats still queued are offered and
  // dropped, then the manager must go idle with every burst answered.
  task automatic wait_for_drain(input string what);
    int unsigned waited;
    waited = 0;
    while (!(queues_empty() && rd_idle && wr_idle && w_order.size() == 0
             && w_beats == aw_total_beats && b_count == aw_handshakes - aw_base)) begin
      @(posedge clk);
      waited++;
      if (waited > 100_000) begin
        fail($sformatf(
             "%s: no drain (rd_idle %0b wr_idle %0b W %0d of %0d)",
             what,
             rd_idle,
             wr_idle,
             w_beats,
             aw_total_beats
             ));
        return;
      end
    end
    repeat (100) @(posedge clk);
    if (!rd_idle || !wr_idle || axi_req.ar_valid || axi_req.aw_valid)
      fail($sformatf("%s: activity after the drain", what));
  endtask

endmodule
