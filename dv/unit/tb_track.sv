// Unit test of the track manager: births, M-of-N, deletion, output records, clears and port priority.
module tb_track #(
  parameter bit Standalone = 1'b1
);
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
  localparam string       TestName  = "tb_track";

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  bit   done;

  // DUT SIGNALS
  ovf_frame_ctx_t           frame_ctx [Clients];
  ovf_partition_t           partition [Clients];
  logic                     commit_clear;
  ovf_partition_t           commit_old;
  ovf_partition_t           commit_new;
  logic [Clients-1:0]       client_clear;
  logic [Clients-1:0]       take_clear;
  logic [Clients-1:0]       fill_clear;
  logic                     eng_valid;
  ovf_trk_req_t             eng_req;
  logic                     rows_valid;
  ovf_trk_req_t             rows_req;
  logic                     port_valid;
  ovf_trk_req_t             port_req;

  // Engine stand-ins: the row writer of the frames and the port traffic
  assign eng_valid = rows_valid || port_valid;
  assign eng_req   = port_valid ? port_req : rows_req;
  logic                     eng_ready;
  logic                     eng_rvalid;
  logic                     gate_valid;
  ovf_trk_req_t             gate_req;
  logic                     gate_ready;
  logic                     gate_rvalid;
  logic [TrackRowWidth-1:0] rdata;
  logic [Clients-1:0]       chk_fault;
  logic                     fin_valid;
  ovf_finish_req_t          fin_req;
  logic                     fin_done;
  ovf_finish_rsp_t          fin_rsp;
  logic [Tracks-1:0]        slot_valid;
  logic [Clients-1:0]       free_valid;
  logic [SlotWidth-1:0]     free_slot [Clients];
  logic [Clients-1:0]       out_start;
  localparam int unsigned OutSlots = 4;  // records the output buffer holds per client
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
    .client_clear_i  (client_clear | take_clear | fill_clear),
    .eng_valid_i     (eng_valid),
    .eng_req_i       (eng_req),
    .eng_ready_o     (eng_ready),
    .eng_rvalid_o    (eng_rvalid),
    .gate_valid_i    (gate_valid),
    .gate_req_i      (gate_req),
    .gate_ready_o    (gate_ready),
    .gate_rvalid_o   (gate_rvalid),
    .rdata_o         (rdata),
    .chk_fault_o     (chk_fault),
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

  // CLOCK, WATCHDOG AND CHECKS
  `include "ovf_tb_unit_nested.svh"

  // PARTITION CHECK
  // Every granted engine or gate access outside its partition is reported
  // as a fault of its client in the next cycle.
  logic [Clients-1:0] fault_expect_q;

  function automatic bit outside(ovf_trk_req_t req);
    return req.slot < partition[req.client].first || req.slot > partition[req.client].last;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_expect_q <= '0;
    end else begin
      check(chk_fault == fault_expect_q, "track access fault");
      for (int c = 0; c < Clients; c++) begin
        fault_expect_q[c] <= (eng_valid && eng_ready && 32'(eng_req.client) == c && outside(eng_req))
                          || (gate_valid && gate_ready && 32'(gate_req.client) == c
                              && outside(gate_req));
      end
    end
  end

  // AXI WRITE MODEL
  // One burst at a time per client, in order, with random stalls. A client
  // set in clear_on_take has its waiting address taken in the cycle of a
  // clear of that client.
  logic [63:0] memory [longint];
  longint      burst_addr [Clients];
  int          burst_beat [Clients];
  bit          burst_open [Clients];
  int          resp_due [Clients][$];
  bit          hold_data [Clients];
  bit          hold_addr [Clients];
  bit          clear_on_take [Clients];

  always @(posedge clk) begin
    wr_resp_valid <= '0;
    wr_resp_error <= 1'b0;
    take_clear    <= '0;
    for (int c = 0; c < Clients; c++) begin
      wr_req_ready[c]  <= !burst_open[c] && !hold_addr[c] && ($urandom_range(3) != 0);
      wr_beat_ready[c] <= burst_open[c] && !hold_data[c] && ($urandom_range(3) != 0);
      if (clear_on_take[c] && wr_req_valid[c] && !wr_req_ready[c] && !burst_open[c]) begin
        wr_req_ready[c]  <= 1'b1;
        take_clear[c]    <= 1'b1;
        clear_on_take[c] = 1'b0;
      end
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

  // CLEAR AT THE PICK
  // A client set in clear_on_fill is cleared in the cycle after its record
  // fill ends, which is the cycle in which an idle writer picks the record.
  bit clear_on_fill [Clients];
  bit pick_at_clear;

  always @(posedge clk) begin
    fill_clear <= '0;
    for (int c = 0; c < Clients; c++) begin
      if (clear_on_fill[c] && dut.u_out.rec_end_i && dut.u_out.fill_active_q
          && dut.u_out.fill_write_q && dut.u_out.fill_client_q == 1'(c)) begin
        fill_clear[c]    <= 1'b1;
        clear_on_fill[c] = 1'b0;
      end
    end
    if (fill_clear[1]) begin
      pick_at_clear <= dut.u_out.send_state_q == 0 && dut.u_out.has_ready == 2'b10;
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
      rows_valid <= 1'b1;
      rows_req   <= '{client: ClientWidth'(client), slot: SlotWidth'(slot), row: RowWidth'(row),
                      write: 1'b1, word_mask: 4'hf,
                      wdata: {state_word(slot, frame, 4*row+3), state_word(slot, frame, 4*row+2),
                              state_word(slot, frame, 4*row+1), state_word(slot, frame, 4*row)}};
      @(posedge clk);
    end
    rows_valid <= 1'b0;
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

  task automatic pulse_client_clear(input int client);
    client_clear[client] <= 1'b1;
    @(posedge clk);
    client_clear[client] <= 1'b0;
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

  // TRACK PORT TRAFFIC
  // Engine and gate stand-ins read and write the scratch rows of one slot
  // while the finish phase works on its output rows. Every read is checked
  // against a row model and its return cycle.
  localparam int unsigned PortSlot = 32;

  typedef struct {
    int                       due;
    logic [TrackRowWidth-1:0] data;
  } expect_t;

  logic [TrackRowWidth-1:0] port_rows [RowsPerSlot];
  expect_t                  eng_expect[$];
  expect_t                  gate_expect[$];
  bit                       port_check;
  int                       port_conflicts;
  int                       eng_holds;
  int                       gate_waits;
  int                       gate_reads;
  int                       gate_accepts;

  function automatic ovf_trk_req_t random_access(input int client, input int slot);
    ovf_trk_req_t req;
    req.client    = ClientWidth'(client);
    req.slot      = SlotWidth'(slot);
    req.row       = RowWidth'($urandom_range(RowsPerSlot - 1, OutputRows));
    req.write     = $urandom_range(1);
    req.word_mask = 4'($urandom_range(15, 1));
    req.wdata     = {$urandom, $urandom, $urandom, $urandom};
    return req;
  endfunction

  function automatic bit finish_holds(input ovf_trk_req_t req);
    return dut.fin_busy && req.client == dut.fin_client && req.slot == dut.fin_slot
        && (dut.fin_all_rows || req.row < RowWidth'(OutputRows));
  endfunction

  function automatic void model_access(input ovf_trk_req_t req, inout expect_t queue[$]);
    if (req.write) begin
      for (int w = 0; w < RowWidth; w++) begin
        if (req.word_mask[w]) port_rows[req.row][32*w+:32] = req.wdata[32*w+:32];
      end
    end else begin
      queue.push_back('{due: cycle + TrackReadLatency, data: port_rows[req.row]});
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && port_check) begin
      // Only the rows of a slot whose finish still drains hold an access back
      check(eng_ready || finish_holds(eng_req), "engine port not ready");
      check(gate_ready == (!eng_valid && !finish_holds(gate_req)),
            $sformatf("gate ready %0d with engine valid %0d", gate_ready, eng_valid));
      if (!eng_ready) eng_holds++;
      if (eng_valid && gate_valid) port_conflicts++;
      if (eng_valid && eng_ready) model_access(eng_req, eng_expect);
      if (gate_valid && gate_ready) begin
        if (!gate_req.write) gate_reads++;
        gate_accepts++;
        model_access(gate_req, gate_expect);
      end
      if (gate_valid && !gate_ready) gate_waits++;
    end
    // Read valids start from random values and settle at the first reset edge
    if (rst_n && eng_rvalid) begin
      if (eng_expect.size() == 0) begin
        check(1'b0, "engine read data without a read");
      end else begin
        automatic expect_t e = eng_expect.pop_front();
        check(e.due == cycle && rdata == e.data,
              $sformatf("engine read due %0d at %0d, data %h, expected %h", e.due, cycle, rdata,
                        e.data));
      end
    end
    if (rst_n && gate_rvalid) begin
      if (gate_expect.size() == 0) begin
        check(1'b0, "gate read data without a read");
      end else begin
        automatic expect_t e = gate_expect.pop_front();
        check(e.due == cycle && rdata == e.data,
              $sformatf("gate read due %0d at %0d, data %h, expected %h", e.due, cycle, rdata,
                        e.data));
      end
    end
  end

  // Both stand-ins are driven from clocked blocks, so that they see the
  // handshake exactly as the monitor does.
  int eng_left;
  int gate_left;

  always @(posedge clk) begin
    if (port_valid && !eng_ready) begin
      port_valid <= 1'b1;
    end else if (eng_left > 0) begin
      // Long busy stretches alternate with sparse accesses
      port_valid <= ((eng_left / 40) % 2 == 0) || ($urandom_range(99) < 30);
      port_req   <= random_access(1, PortSlot);
      eng_left--;
      if (eng_left == 0) port_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (gate_valid && gate_ready) gate_left--;
    if (!gate_valid || gate_ready) begin
      gate_valid <= (gate_left > 0) && ($urandom_range(2) != 0);
      gate_req   <= random_access(1, PortSlot);
    end
  end

  function automatic logic [31:0] status_of(int age, int misses, int history, bit [1:0] state);
    return {8'(age), 8'(misses), 8'(history), 6'd0, state};
  endfunction

  task automatic check_record(input longint base, input int n, input int id, input logic [31:0] status,
                              input logic [31:0] det, input logic [31:0] distance, input int slot,
                              input int frame);
    check(record_word(base, n, 0) == 32'(id) && record_word(base, n, 1) == status
          && record_word(base, n, 2) == det && record_word(base, n, 3) == distance,
          $sformatf("record %0d at %h: %h %h %h %h, expected id %0d status %h", n, base,
                    record_word(base, n, 0), record_word(base, n, 1), record_word(base, n, 2),
                    record_word(base, n, 3), id, status));
    for (int w = 4; w < 32; w++) begin
      check(record_word(base, n, w) == state_word(slot, frame, w),
            $sformatf("record %0d at %h word %0d", n, base, w));
    end
  endtask

  // As from the partition guard: the new range is active in the cycle of
  // the clear, and the old range is the one it replaced.
  task automatic pulse_commit(input int client, input int new_first, input int new_last);
    commit_old        <= partition[client];
    commit_new        <= '{first: SlotWidth'(new_first), last: SlotWidth'(new_last), base: '0,
                           limit: '0};
    partition[client] <= '{first: SlotWidth'(new_first), last: SlotWidth'(new_last), base: '0,
                           limit: '0};
    commit_clear      <= 1'b1;
    @(posedge clk);
    commit_clear <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    ovf_finish_rsp_t rsp;
    logic [31:0]     valid_low;
    errors        = 0;
    done          = 1'b0;
    port_check    = 1'b0;
    port_conflicts = 0;
    eng_holds     = 0;
    eng_left      = 0;
    gate_left     = 0;
    gate_waits    = 0;
    gate_reads    = 0;
    gate_accepts  = 0;
    cycle         = 0;
    rst_n         = 1'b0;
    commit_clear  = 1'b0;
    commit_old    = '0;
    commit_new    = '0;
    client_clear  = '0;
    rows_valid    = 1'b0;
    rows_req      = '0;
    port_valid    = 1'b0;
    port_req      = '0;
    gate_valid    = 1'b0;
    gate_req      = '0;
    fin_valid     = 1'b0;
    fin_req       = '0;
    out_start     = '0;
    foreach (burst_open[c]) burst_open[c] = 0;
    foreach (hold_data[c]) hold_data[c] = 0;
    foreach (hold_addr[c]) hold_addr[c] = 0;
    foreach (clear_on_take[c]) clear_on_take[c] = 0;
    foreach (clear_on_fill[c]) clear_on_fill[c] = 0;
    pick_at_clear = 1'b0;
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
    valid_low = slot_valid[31:0];
    pulse_client_clear(1);
    @(posedge clk);
    check(slot_valid[63:32] == '0, "client clear");
    // Free slots follow the valid bits one cycle later
    @(posedge clk);
    check(free_valid[1] && free_slot[1] == SlotWidth'(32), "free slot after the client clear");
    check(slot_valid[31:0] == valid_low && valid_low != '0, "client 0 keeps its tracks");
    pulse_out_start(1, 64'h9_0000, 32);
    write_rows(1, 32, 0);
    finish(1, 32, 1'b1, 1'b0, 1'b0, 1'b0, 7, rsp);
    while (!out_idle[1]) @(posedge clk);
    check(record_word(64'h9_0000, 0, 0) == 32'd0, "ID restarts after a clear");

    // ENGINE AND GATE ON THE TRACK PORT, FINISH PHASE BESIDE THEM
    // The birth zeroed the scratch rows of the slot.
    foreach (port_rows[r]) port_rows[r] = '0;
    port_check <= 1'b1;
    eng_left  = 600;
    gate_left = 200;
    fork
      wait (eng_left == 0);
      wait (gate_left == 0);
      begin
        repeat (20) @(posedge clk);
        finish(1, PortSlot, 1'b0, 1'b1, 1'b0, 1'b0, 77, rsp);
        check(!rsp.deleted && rsp.record, "update beside port traffic");
      end
    join
    repeat (4) @(posedge clk);
    port_check <= 1'b0;
    check(eng_expect.size() == 0 && gate_expect.size() == 0, "reads without data");
    check(port_conflicts > 50 && gate_waits > 50 && gate_reads > 50,
          $sformatf("port traffic: %0d conflicts, %0d gate waits, %0d gate reads", port_conflicts,
                    gate_waits, gate_reads));
    $display("port traffic: %0d conflicts, %0d gate waits, %0d gate reads, %0d accepts, %0d holds",
             port_conflicts, gate_waits, gate_reads, gate_accepts, eng_holds);
    while (!out_idle[1]) @(posedge clk);
    check_record(64'h9_0000, 1, 0, status_of(2, 0, 3, TrackConfirmed), 32'd77, 32'h4000_0000,
                 PortSlot, 0);

    // COMMIT CLEARS THE OLD AND THE NEW RANGE
    write_rows(1, 33, 0);
    finish(1, 33, 1'b1, 1'b0, 1'b0, 1'b0, 5, rsp);
    write_rows(1, 50, 0);
    finish(1, 50, 1'b1, 1'b0, 1'b0, 1'b0, 6, rsp);
    while (!out_idle[1]) @(posedge clk);
    valid_low = slot_valid[31:0];
    check(valid_low != '0, "client 0 holds no track");
    check(slot_valid[32] && slot_valid[33] && slot_valid[50], "valid bits before the commit");
    pulse_commit(1, 48, 63);
    check(slot_valid[63:32] == '0, $sformatf("valid bits %h after the commit", slot_valid[63:32]));
    check(slot_valid[31:0] == valid_low, "valid bits of client 0 kept over the commit");
    // and a new partition two cycles later
    repeat (2) @(posedge clk);
    check(free_valid[1] && free_slot[1] == SlotWidth'(48), "free slot in the new range");

    // CLIENT CLEAR WITH A RECORD ON THE BUS AND THE REST QUEUED
    pulse_out_start(1, 64'ha_0000, 32);
    hold_data[1] = 1'b1;
    for (int b = 0; b < OutSlots; b++) begin
      write_rows(1, 48 + b, 1);
      finish(1, 48 + b, 1'b1, 1'b0, 1'b0, 1'b0, 8 + b, rsp);
    end
    while (!burst_open[1]) @(posedge clk);
    repeat (5) @(posedge clk);
    check(!out_room[1] && !out_idle[1], "every record place filled");
    pulse_client_clear(1);
    hold_data[1] = 1'b0;
    while (!out_idle[1]) @(posedge clk);
    check(out_room[1] && slot_valid[63:32] == '0, "client 1 after its clear");
    check_record(64'ha_0000, 0, 3, status_of(1, 0, 1, TrackTentative), 32'd8, 32'd0, 48, 1);
    for (int b = 1; b < OutSlots; b++) begin
      check(!memory.exists(64'ha_0000 + 64'(b) * 128), "queued record written after the clear");
    end
    check(slot_valid[31:0] == valid_low, "valid bits of client 0 kept over the clear");

    // Both buffer entries work after the clear, IDs restart
    pulse_out_start(1, 64'hb_0000, 32);
    for (int b = 0; b < 3; b++) begin
      write_rows(1, 48 + b, 2);
      finish(1, 48 + b, 1'b1, 1'b0, 1'b0, 1'b0, 10 + b, rsp);
    end
    while (!out_idle[1]) @(posedge clk);
    for (int b = 0; b < 3; b++) begin
      check_record(64'hb_0000, b, b, status_of(1, 0, 1, TrackTentative), 32'(10 + b), 32'd0, 48 + b, 2);
    end

    // CLEAR WHILE A FINISH DRAINS
    // First during the scratch writes, then during the record copy. Neither
    // record reaches memory, and the slot is free again.
    pulse_client_clear(1);
    for (int wait_cycles = 0; wait_cycles < 16; wait_cycles += 12) begin
      automatic longint base = 64'hd_0000 + 64'h1000 * wait_cycles;
      pulse_out_start(1, base, 32);
      write_rows(1, 48, 4);
      finish(1, 48, 1'b1, 1'b0, 1'b0, 1'b0, 30, rsp);
      repeat (wait_cycles) @(posedge clk);
      check(!out_idle[1], "client idle while its finish drains");
      check((wait_cycles == 0) ? dut.fin_all_rows : (dut.fin_busy && !dut.record_reserve[1]),
            $sformatf("finish phase at the clear %0d cycles in", wait_cycles));
      pulse_client_clear(1);
      while (!out_idle[1]) @(posedge clk);
      repeat (40) @(posedge clk);
      check(slot_valid[63:48] == '0, "valid bits after a clear under a finish");
      check(!memory.exists(base), $sformatf("record written after a clear %0d cycles into the finish",
                                            wait_cycles));
    end
    pulse_out_start(1, 64'hf_0000, 32);
    write_rows(1, 48, 5);
    finish(1, 48, 1'b1, 1'b0, 1'b0, 1'b0, 31, rsp);
    while (!out_idle[1]) @(posedge clk);
    check_record(64'hf_0000, 0, 0, status_of(1, 0, 1, TrackTentative), 32'd31, 32'd0, 48, 5);

    // Client 0 keeps its ID count
    pulse_out_start(0, 64'hc_0000, 32);
    begin
      automatic int slot = int'(free_slot[0]);
      write_rows(0, slot, 3);
      finish(0, slot, 1'b1, 1'b0, 1'b0, 1'b0, 4, rsp);
      while (!out_idle[0]) @(posedge clk);
      check_record(64'hc_0000, 0, model_next_id[0], status_of(1, 0, 1, TrackTentative), 32'd4, 32'd0,
                   slot, 3);
      model[slot] = '{valid: 1, state: 2'd1, history: 1, age: 1, misses: 0,
                      id: model_next_id[0]++};
    end

    // CLEAR WITH A RECORD WAITING FOR ITS ADDRESS
    // The writer offers the record of client 1 and the bus holds it back.
    // The clear withdraws it, and the writer serves client 0 next.
    pulse_client_clear(1);
    hold_addr[0] = 1'b1;
    hold_addr[1] = 1'b1;
    pulse_out_start(1, 64'h10_0000, 32);
    pulse_out_start(0, 64'h11_0000, 32);
    write_rows(1, 48, 6);
    finish(1, 48, 1'b1, 1'b0, 1'b0, 1'b0, 40, rsp);
    while (!wr_req_valid[1]) @(posedge clk);
    begin
      automatic int slot = int'(free_slot[0]);
      automatic int id   = model_next_id[0]++;
      automatic int wait_cycles;
      automatic int offers = 0;
      check(free_valid[0], "client 0 has a free slot");
      write_rows(0, slot, 6);
      finish(0, slot, 1'b1, 1'b0, 1'b0, 1'b0, 41, rsp);
      model[slot] = '{valid: 1, state: 2'd1, history: 1, age: 1, misses: 0, id: id};
      repeat (20) @(posedge clk);
      check(wr_req_valid == 2'b10 && dut.u_out.ready_q[0] == 1,
            "client 1 offers its record and client 0 waits");
      pulse_client_clear(1);
      hold_addr[0] = 1'b0;
      for (wait_cycles = 0; wait_cycles < 400 && !out_idle[0]; wait_cycles++) begin
        @(posedge clk);
        if (wr_req_valid[1]) offers++;
      end
      check(offers == 0, $sformatf("withdrawn record offered in %0d cycles after the clear", offers));
      check(out_idle[0], "record of client 0 not written after the withdrawal");
      check(out_idle[1] && out_room[1] && dut.u_out.used_q[1] == 0,
            "client 1 holds a record place after the withdrawal");
      check(out_records[0] == 16'd1 && out_records[1] == 16'd1,
            $sformatf("records %0d and %0d", out_records[0], out_records[1]));
      check_record(64'h11_0000, 0, id, status_of(1, 0, 1, TrackTentative), 32'd41, 32'd0, slot, 6);
      hold_addr[1] = 1'b0;
      repeat (100) @(posedge clk);
      check(!memory.exists(64'h10_0000), "withdrawn record written");
    end

    // Every record place of client 1 works after the withdrawal
    pulse_out_start(1, 64'h12_0000, 32);
    for (int b = 0; b < OutSlots + 1; b++) begin
      write_rows(1, 48 + b, 7);
      finish(1, 48 + b, 1'b1, 1'b0, 1'b0, 1'b0, 50 + b, rsp);
    end
    while (!out_idle[1]) @(posedge clk);
    for (int b = 0; b < OutSlots + 1; b++) begin
      check_record(64'h12_0000, b, b, status_of(1, 0, 1, TrackTentative), 32'(50 + b), 32'd0, 48 + b,
                   7);
    end

    // CLEAR IN THE CYCLE OF THE PICK
    pulse_client_clear(1);
    pulse_out_start(1, 64'h13_0000, 32);
    clear_on_fill[1] = 1'b1;
    write_rows(1, 48, 8);
    finish(1, 48, 1'b1, 1'b0, 1'b0, 1'b0, 60, rsp);
    while (clear_on_fill[1]) @(posedge clk);
    repeat (100) @(posedge clk);
    check(pick_at_clear, "writer idle with only the record of client 1 ready at the clear");
    check(out_idle[1] && dut.u_out.used_q[1] == 0 && dut.u_out.ready_q[1] == 0,
          "client 1 holds a record place after a clear at the pick");
    check(!memory.exists(64'h13_0000), "record picked in the cycle of the clear written");

    // CLEAR IN THE CYCLE THE ADDRESS IS TAKEN
    // The burst has begun, so it completes.
    pulse_out_start(1, 64'h14_0000, 32);
    hold_addr[1] = 1'b1;
    write_rows(1, 48, 9);
    finish(1, 48, 1'b1, 1'b0, 1'b0, 1'b0, 70, rsp);
    while (!wr_req_valid[1]) @(posedge clk);
    repeat (5) @(posedge clk);
    clear_on_take[1] = 1'b1;
    while (clear_on_take[1]) @(posedge clk);
    hold_addr[1] = 1'b0;
    while (!out_idle[1]) @(posedge clk);
    check(slot_valid[63:48] == '0, "valid bits after a clear at the address");
    check_record(64'h14_0000, 0, 0, status_of(1, 0, 1, TrackTentative), 32'd70, 32'd0, 48, 9);
    check(!memory.exists(64'h14_0000 + 128), "record past the one on the bus");

    finish_test();
  end

endmodule
