// Unit test of the track manager: births, M-of-N, deletion, output records and capacity.
module tb_track;
  import ovf_pkg::*;

  localparam ovf_cfg_t Cfg = '{
    Clients:         2,
    Tracks:          64,
    Detections:      256,
    Lanes:           8,
    DescQueueDepth:  4,
    ComplQueueDepth: 4,
    AxiAddrWidth:    40,
    AxiIdWidth:      4
  };
  localparam int unsigned Clients   = 2;
  localparam int unsigned Tracks    = 64;
  localparam int unsigned MaxCycles = 400000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("ERROR %s", what);
    end
  endtask

  // DUT SIGNALS
  ovf_frame_ctx_t           frame_ctx [Clients];
  ovf_partition_t           partition [Clients];
  logic                     commit_clear;
  ovf_partition_t           commit_old;
  ovf_partition_t           commit_new;
  logic [Clients-1:0]       client_clear;
  logic                     eng_valid;
  ovf_trk_req_t             eng_req;
  logic                     eng_ready;
  logic                     eng_rvalid;
  logic                     gate_valid;
  ovf_trk_req_t             gate_req;
  logic                     gate_ready;
  logic                     gate_rvalid;
  logic [TrackRowWidth-1:0] rdata;
  logic                     chk_valid;
  logic [ClientWidth-1:0]   chk_client;
  logic [SlotWidth-1:0]     chk_slot;
  logic                     chk_ok;
  logic                     fin_valid;
  ovf_finish_req_t          fin_req;
  logic                     fin_done;
  ovf_finish_rsp_t          fin_rsp;
  logic [Tracks-1:0]        slot_valid;
  logic [Clients-1:0]       free_valid;
  logic [SlotWidth-1:0]     free_slot [Clients];
  logic [Clients-1:0]       out_start;
  logic [Clients-1:0]       out_room;
  logic [Clients-1:0]       out_idle;
  logic [Clients-1:0]       out_error;
  logic [15:0]              out_records [Clients];
  logic [Clients-1:0]       out_overflow;
  logic [15:0]              npd_deleted [Clients];
  logic [15:0]              below_rmin [Clients];
  logic [15:0]              births [Clients];
  logic [Clients-1:0]       wr_req_valid;
  ovf_wr_req_t              wr_req [Clients];
  logic [Clients-1:0]       wr_req_ready;
  logic [Clients-1:0]       wr_beat_valid;
  ovf_wr_beat_t             wr_beat [Clients];
  logic [Clients-1:0]       wr_beat_ready;
  logic [Clients-1:0]       wr_resp_valid;
  logic                     wr_resp_error;

  ovf_track_mgr #(
    .Cfg (Cfg)
  ) dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .frame_ctx_i     (frame_ctx),
    .partition_i     (partition),
    .commit_clear_i  (commit_clear),
    .commit_old_i    (commit_old),
    .commit_new_i    (commit_new),
    .client_clear_i  (client_clear),
    .eng_valid_i     (eng_valid),
    .eng_req_i       (eng_req),
    .eng_ready_o     (eng_ready),
    .eng_rvalid_o    (eng_rvalid),
    .gate_valid_i    (gate_valid),
    .gate_req_i      (gate_req),
    .gate_ready_o    (gate_ready),
    .gate_rvalid_o   (gate_rvalid),
    .rdata_o         (rdata),
    .chk_valid_o     (chk_valid),
    .chk_client_o    (chk_client),
    .chk_slot_o      (chk_slot),
    .chk_ok_i        (chk_ok),
    .fin_valid_i     (fin_valid),
    .fin_req_i       (fin_req),
    .fin_done_o      (fin_done),
    .fin_rsp_o       (fin_rsp),
    .slot_valid_o    (slot_valid),
    .free_valid_o    (free_valid),
    .free_slot_o     (free_slot),
    .out_start_i     (out_start),
    .out_room_o      (out_room),
    .out_idle_o      (out_idle),
    .out_error_o     (out_error),
    .out_records_o   (out_records),
    .out_overflow_o  (out_overflow),
    .npd_deleted_o   (npd_deleted),
    .below_rmin_o    (below_rmin),
    .births_o        (births),
    .wr_req_valid_o  (wr_req_valid),
    .wr_req_o        (wr_req),
    .wr_req_ready_i  (wr_req_ready),
    .wr_beat_valid_o (wr_beat_valid),
    .wr_beat_o       (wr_beat),
    .wr_beat_ready_i (wr_beat_ready),
    .wr_resp_valid_i (wr_resp_valid),
    .wr_resp_error_i (wr_resp_error)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("TEST FAILED tb_track watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // GUARD STAND-IN
  assign chk_ok = (chk_slot >= partition[chk_client].first) && (chk_slot <= partition[chk_client].last);

  // AXI WRITE MODEL
  // One burst at a time per client, in order, with random stalls.
  logic [63:0] memory [longint];
  longint      burst_addr [Clients];
  int          burst_beat [Clients];
  bit          burst_open [Clients];
  int          resp_due [Clients][$];

  always @(posedge clk) begin
    wr_resp_valid <= '0;
    wr_resp_error <= 1'b0;
    for (int c = 0; c < Clients; c++) begin
      wr_req_ready[c]  <= !burst_open[c] && ($urandom_range(3) != 0);
      wr_beat_ready[c] <= burst_open[c] && ($urandom_range(3) != 0);
      if (wr_req_valid[c] && wr_req_ready[c]) begin
        check(wr_req[c].beats == 5'd16, "record burst length");
        burst_addr[c] = longint'(wr_req[c].addr);
        burst_beat[c] = 0;
        burst_open[c] = 1'b1;
        wr_req_ready[c] <= 1'b0;
      end
      if (wr_beat_valid[c] && wr_beat_ready[c]) begin
        memory[burst_addr[c] + 8 * burst_beat[c]] = wr_beat[c].data;
        check(wr_beat[c].last == (burst_beat[c] == 15), "last beat flag");
        burst_beat[c]++;
        if (burst_beat[c] == 16) begin
          burst_open[c] = 1'b0;
          wr_beat_ready[c] <= 1'b0;
          resp_due[c].push_back(cycle + 20);
        end
      end
      if (resp_due[c].size() != 0 && resp_due[c][0] <= cycle) begin
        void'(resp_due[c].pop_front());
        wr_resp_valid[c] <= 1'b1;
      end
    end
  end

  function automatic logic [31:0] record_word(longint base, int n, int word);
    logic [63:0] beat;
    longint      addr;
    addr = base + 128 * n + 8 * (word / 2);
    if (!memory.exists(addr)) return 32'hxxxx_xxxx;
    beat = memory[addr];
    return (word % 2 == 0) ? beat[31:0] : beat[63:32];
  endfunction

  // ENGINE STAND-IN
  // State words are a pattern of slot and frame so that the record content
  // can be checked.
  function automatic logic [31:0] state_word(int slot, int frame, int word);
    return {8'(slot), 8'(frame), 16'(word)};
  endfunction

  task automatic write_rows(input int client, input int slot, input int frame);
    for (int row = 1; row < OutputRows; row++) begin
      eng_valid <= 1'b1;
      eng_req   <= '{client: ClientWidth'(client), slot: SlotWidth'(slot), row: RowWidth'(row),
                     write: 1'b1, word_mask: 4'hf,
                     wdata: {state_word(slot, frame, 4*row+3), state_word(slot, frame, 4*row+2),
                             state_word(slot, frame, 4*row+1), state_word(slot, frame, 4*row)}};
      @(posedge clk);
    end
    eng_valid <= 1'b0;
  endtask

  task automatic finish(input int client, input int slot, input bit birth, input bit hit,
                        input bit npd, input bit below, input int det, output ovf_finish_rsp_t rsp);
    while (!out_room[client]) @(posedge clk);
    fin_valid <= 1'b1;
    fin_req   <= '{client: ClientWidth'(client), slot: SlotWidth'(slot), birth: birth, hit: hit,
                   npd: npd, below_rmin: below, det_index: 32'(det),
                   distance: hit ? 32'h4000_0000 : 32'h0};
    @(posedge clk);
    while (!fin_done) @(posedge clk);
    rsp = fin_rsp;
    fin_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic pulse_out_start(input int client, input longint base, input int capacity);
    frame_ctx[client].desc.out_addr     = AddrWidth'(base);
    frame_ctx[client].desc.out_capacity = (SlotWidth + 1)'(capacity);
    out_start[client] <= 1'b1;
    @(posedge clk);
    out_start[client] <= 1'b0;
    @(posedge clk);
  endtask

  // REFERENCE OF THE TRACK RULES
  typedef struct {
    bit       valid;
    bit [1:0] state;
    int       history;
    int       age;
    int       misses;
    int       id;
  } model_t;

  model_t model [Tracks];
  int     model_next_id [Clients];
  int     param_m;
  int     param_n;
  int     param_k;

  // Returns 1 when the track is deleted
  function automatic bit model_update(int slot, bit hit, bit npd, bit below);
    bit effective;
    int ones;
    if (npd) begin
      model[slot].valid = 0;
      return 1;
    end
    effective = hit && !below;
    model[slot].history = ((model[slot].history << 1) | effective) & ((1 << param_n) - 1);
    model[slot].age     = (model[slot].age < 255) ? model[slot].age + 1 : 255;
    model[slot].misses  = effective ? 0 : ((model[slot].misses < 255) ? model[slot].misses + 1 : 255);
    ones = $countones(model[slot].history);
    if (model[slot].state == 2'd1 && ones >= param_m) model[slot].state = 2'd2;
    if ((model[slot].state == 2'd2 && model[slot].misses >= param_k)
        || (model[slot].state == 2'd1 && model[slot].age >= param_n)) begin
      model[slot].valid = 0;
      return 1;
    end
    return 0;
  endfunction

  function automatic logic [31:0] model_status(int slot);
    return {8'(model[slot].age), 8'(model[slot].misses), 8'(model[slot].history), 6'd0,
            model[slot].state};
  endfunction

  // One frame of client 0: updates in slot order, then births
  task automatic run_frame(input int frame, input int capacity, input int births_wanted);
    ovf_finish_rsp_t rsp;
    longint          base;
    int              expect_slot [$];
    int              expect_det [$];
    int              expect_hit [$];
    int              expect_deleted;
    int              npd_count;
    int              below_count;
    base = 64'h1000 + 64'h2000 * frame;
    pulse_out_start(0, base, capacity);
    expect_deleted = 0;
    npd_count      = 0;
    below_count    = 0;
    for (int slot = 0; slot < 32; slot++) begin
      if (model[slot].valid) begin
        automatic int  pick  = $urandom_range(9);
        automatic bit  hit   = pick < 5;
        automatic bit  npd   = pick == 9;
        automatic bit  below = pick == 8;
        automatic bit  gone;
        check(slot_valid[slot], $sformatf("slot %0d should be valid", slot));
        write_rows(0, slot, frame);
        gone = model_update(slot, hit, npd, below);
        finish(0, slot, 1'b0, hit, npd, below, slot + 100, rsp);
        check(rsp.deleted == gone, $sformatf("frame %0d slot %0d deleted %0d, expected %0d",
                                             frame, slot, rsp.deleted, gone));
        if (npd) npd_count++;
        else if (below) below_count++;
        if (!gone) begin
          expect_slot.push_back(slot);
          expect_det.push_back((hit && !below) ? slot + 100 : -1);
          expect_hit.push_back(hit && !below);
        end
      end
    end
    for (int b = 0; b < births_wanted; b++) begin
      automatic int slot;
      if (!free_valid[0]) break;
      slot = int'(free_slot[0]);
      check(!slot_valid[slot] && slot < 32, $sformatf("free slot %0d", slot));
      write_rows(0, slot, frame);
      finish(0, slot, 1'b1, 1'b0, 1'b0, 1'b0, 200 + b, rsp);
      model[slot] = '{valid: 1, state: 2'd1, history: 1, age: 1, misses: 0,
                      id: model_next_id[0]++};
      expect_slot.push_back(slot);
      expect_det.push_back(200 + b);
      expect_hit.push_back(0);
    end
    while (!out_idle[0]) @(posedge clk);

    // Records in order, up to the capacity
    check(out_records[0] == 16'(expect_slot.size()),
          $sformatf("frame %0d records %0d, expected %0d", frame, out_records[0], expect_slot.size()));
    check(out_overflow[0] == (expect_slot.size() > capacity), "overflow flag");
    check(npd_deleted[0] == 16'(npd_count) && below_rmin[0] == 16'(below_count), "npd and below counts");
    for (int n = 0; n < expect_slot.size(); n++) begin
      automatic int slot = expect_slot[n];
      if (n >= capacity) begin
        check(!memory.exists(base + 128 * n), $sformatf("record %0d past the capacity", n));
        continue;
      end
      check(record_word(base, n, 0) == 32'(model[slot].id),
            $sformatf("frame %0d record %0d id %0d, expected %0d", frame, n, record_word(base, n, 0),
                      model[slot].id));
      check(record_word(base, n, 1) == model_status(slot),
            $sformatf("frame %0d record %0d status %h, expected %h", frame, n,
                      record_word(base, n, 1), model_status(slot)));
      check(record_word(base, n, 2) == ((expect_det[n] < 0) ? 32'hffff_ffff : 32'(expect_det[n])),
            $sformatf("record %0d detection %h", n, record_word(base, n, 2)));
      check(record_word(base, n, 3) == (expect_hit[n] ? 32'h4000_0000 : 32'h0),
            $sformatf("record %0d distance %h", n, record_word(base, n, 3)));
      for (int w = 4; w < 32; w++) begin
        check(record_word(base, n, w) == state_word(slot, frame, w),
              $sformatf("record %0d word %0d", n, w));
      end
    end
  endtask

  initial begin
    ovf_finish_rsp_t rsp;
    errors        = 0;
    cycle         = 0;
    rst_n         = 1'b0;
    commit_clear  = 1'b0;
    commit_old    = '0;
    commit_new    = '0;
    client_clear  = '0;
    eng_valid     = 1'b0;
    eng_req       = '0;
    gate_valid    = 1'b0;
    gate_req      = '0;
    fin_valid     = 1'b0;
    fin_req       = '0;
    out_start     = '0;
    foreach (burst_open[c]) burst_open[c] = 0;
    foreach (model[s]) model[s] = '{valid: 0, state: 0, history: 0, age: 0, misses: 0, id: 0};
    model_next_id = '{default: 0};
    param_m = 2;
    param_n = 3;
    param_k = 2;
    for (int c = 0; c < Clients; c++) begin
      frame_ctx[c] = '0;
      frame_ctx[c].params.m = 4'(param_m);
      frame_ctx[c].params.n = 4'(param_n);
      frame_ctx[c].params.k = 4'(param_k);
      partition[c] = '{first: SlotWidth'(32 * c), last: SlotWidth'(32 * c + 31), base: '0, limit: '0};
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Frames of births, M-of-N and deletions, one with a small capacity
    for (int frame = 0; frame < 12; frame++) begin
      run_frame(frame, (frame == 5) ? 3 : 32, (frame < 3) ? 12 : 4);
    end

    // Full partition of client 1
    pulse_out_start(1, 64'h8_0000, 32);
    for (int b = 0; b < 33; b++) begin
      if (!free_valid[1]) begin
        check(b == 32, $sformatf("partition full after %0d births", b));
        break;
      end
      check(int'(free_slot[1]) == 32 + b, $sformatf("free slot %0d, expected %0d", free_slot[1], 32 + b));
      write_rows(1, int'(free_slot[1]), 0);
      finish(1, int'(free_slot[1]), 1'b1, 1'b0, 1'b0, 1'b0, b, rsp);
    end
    check(!free_valid[1] && births[1] == 16'd32, "client 1 partition full");
    while (!out_idle[1]) @(posedge clk);
    check(record_word(64'h8_0000, 31, 0) == 32'd31, "ID of the last birth of client 1");

    // Client clear drops the tracks and restarts the IDs
    client_clear <= 2'b10;
    @(posedge clk);
    client_clear <= '0;
    @(posedge clk);
    check(slot_valid[63:32] == '0 && free_valid[1] && free_slot[1] == SlotWidth'(32), "client clear");
    pulse_out_start(1, 64'h9_0000, 32);
    write_rows(1, 32, 0);
    finish(1, 32, 1'b1, 1'b0, 1'b0, 1'b0, 7, rsp);
    while (!out_idle[1]) @(posedge clk);
    check(record_word(64'h9_0000, 0, 0) == 32'd0, "ID restarts after a clear");

    if (errors == 0) begin
      $display("TEST PASSED tb_track");
    end else begin
      $display("TEST FAILED tb_track with %0d errors", errors);
    end
    $finish;
  end

endmodule
