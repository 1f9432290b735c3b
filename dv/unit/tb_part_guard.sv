// Unit testbench of the partition guard: commit checks and access checks against a model.
module tb_part_guard;
  import ovf_pkg::*;

  // Three clients, so that index 3 is a client that is not built
  localparam ovf_cfg_t Cfg = '{
    Clients: 3,
    Tracks: 64,
    Detections: 256,
    Lanes: 8,
    DescQueueDepth: 4,
    ComplQueueDepth: 4,
    AxiAddrWidth: 40,
    AxiIdWidth: 4
  };

  localparam int unsigned ClientCount = Cfg.Clients;
  localparam int unsigned TrackCount = Cfg.Tracks;
  localparam int unsigned WatchdogCycles = 100_000;
  localparam int unsigned ErrorLines = 19;
  localparam int unsigned RandomRounds = 3000;
  localparam int unsigned BusySources = 6;

  logic                             clk;
  logic                             rst_n;

  ovf_partition_t                   stage          [ClientCount];
  logic           [ClientCount-1:0] client_busy;
  logic           [ClientCount-1:0] busy_source    [BusySources];
  logic                             commit_valid;
  logic           [ClientWidth-1:0] commit_client;
  logic           [ClientCount-1:0] commit_ready;
  logic                             commit_ok;
  ovf_partition_t                   active         [ClientCount];
  logic                             commit_clear;
  ovf_partition_t                   commit_old;
  ovf_partition_t                   commit_new;
  logic                             rd_chk_load;
  logic                             rd_chk_valid;
  logic           [ClientWidth-1:0] rd_chk_client;
  logic           [  AddrWidth-1:0] rd_chk_addr;
  logic           [  AddrWidth-1:0] rd_chk_last;
  logic                             rd_chk_ok;
  logic                             wr_chk_load;
  logic                             wr_chk_valid;
  logic           [ClientWidth-1:0] wr_chk_client;
  logic           [  AddrWidth-1:0] wr_chk_addr;
  logic           [  AddrWidth-1:0] wr_chk_last;
  logic                             wr_chk_ok;
  logic           [ClientCount-1:0] read_refused;
  logic           [ClientCount-1:0] write_refused;
  logic           [ClientCount-1:0] fault;

  // The register file selects the result of the client it writes
  assign commit_ok = (int'(commit_client) < ClientCount) && commit_ready[commit_client];

  ovf_part_guard #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .stage_i             (stage),
    .client_enable_i     (busy_source[0]),
    .frame_busy_i        (busy_source[1]),
    .desc_valid_i        (busy_source[2]),
    .rd_outstanding_i    (busy_source[3]),
    .wr_outstanding_i    (busy_source[4]),
    .soft_reset_busy_i   (busy_source[5]),
    .commit_valid_i      (commit_valid),
    .commit_client_i     (commit_client),
    .commit_ready_o      (commit_ready),
    .active_o            (active),
    .commit_clear_o      (commit_clear),
    .commit_old_o        (commit_old),
    .commit_new_o        (commit_new),
    .rd_chk_load_i       (rd_chk_load),
    .rd_chk_next_valid_i (rd_chk_valid),
    .rd_chk_next_client_i(rd_chk_client),
    .rd_chk_next_addr_i  (rd_chk_addr),
    .rd_chk_next_last_i  (rd_chk_last),
    .rd_chk_ok_o         (rd_chk_ok),
    .wr_chk_load_i       (wr_chk_load),
    .wr_chk_next_valid_i (wr_chk_valid),
    .wr_chk_next_client_i(wr_chk_client),
    .wr_chk_next_addr_i  (wr_chk_addr),
    .wr_chk_next_last_i  (wr_chk_last),
    .wr_chk_ok_o         (wr_chk_ok),
    .read_refused_o      (read_refused),
    .write_refused_o     (write_refused),
    .fault_o             (fault)
  );

  // CLOCK, WATCHDOG AND ERRORS
  `include "ovf_tb_unit_common.svh"

  // MODEL
  ovf_partition_t model_active[ClientCount];
  bit             model_window[ClientCount];  // a window was committed

  function automatic bit overlaps(logic [63:0] a_first, logic [63:0] a_last, logic [63:0] b_first,
                                  logic [63:0] b_last);
    return !(a_last < b_first || b_last < a_first);
  endfunction

  function automatic bit model_commit_ok(int c);
    ovf_partition_t s;
    if (c >= ClientCount) return 1'b0;
    s = stage[c];
    if (client_busy[c]) return 1'b0;
    if (s.first > s.last || int'(s.last) >= TrackCount) return 1'b0;
    if (s.base > s.limit || s.limit >= (64'd1 << Cfg.AxiAddrWidth)) return 1'b0;
    for (int o = 0; o < ClientCount; o++) begin
      if (o == c) continue;
      if (overlaps(
          64'(s.first), 64'(s.last), 64'(model_active[o].first), 64'(model_active[o].last)
        ))
        return 1'b0;
      if (model_window[o] && overlaps(s.base, s.limit, model_active[o].base, model_active[o].limit))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit model_addr_ok(int c, logic [63:0] first, logic [63:0] last);
    return c < ClientCount && model_window[c] && first <= last
        && first >= model_active[c].base && last <= model_active[c].limit;
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < ClientCount; c++) begin
      model_active[c].first = SlotWidth'(c * (TrackCount / ClientCount));
      model_active[c].last = SlotWidth'((c + 1) * (TrackCount / ClientCount) - 1);
      model_active[c].base = '0;
      model_active[c].limit = '0;
      model_window[c] = 1'b0;
    end
  endfunction

  // CHECK SLOTS
  // The guard answers for the slot it loaded at the last edge with a load
  // strobe, as the slot of the AXI unit does.
  typedef struct {
    bit          valid;
    int          client;
    logic [63:0] addr;
    logic [63:0] last;
  } slot_t;

  slot_t model_rd_slot;
  slot_t model_wr_slot;

  function automatic void load_slot(ref slot_t slot, input logic load, logic valid,
                                    logic [ClientWidth-1:0] client, logic [63:0] addr,
                                    logic [63:0] last);
    if (load) begin
      slot.valid = valid;
      if (valid) begin
        slot.client = int'(client);
        slot.addr   = addr;
        slot.last   = last;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_rd_slot = '{valid: 1'b0, client: 0, addr: '0, last: '0};
      model_wr_slot = '{valid: 1'b0, client: 0, addr: '0, last: '0};
    end else begin
      load_slot(model_rd_slot, rd_chk_load, rd_chk_valid, rd_chk_client, rd_chk_addr, rd_chk_last);
      load_slot(model_wr_slot, wr_chk_load, wr_chk_valid, wr_chk_client, wr_chk_addr, wr_chk_last);
    end
  end

  // DRIVERS
  // Inputs change after the falling edge, outputs are compared just before
  // the rising edge.
  int commits_accepted = 0;
  int commits_refused = 0;
  int faults_expected      [ClientCount];
  int faults_seen          [ClientCount];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < ClientCount; c++) begin
        if (fault[c]) faults_seen[c]++;
      end
    end
  end

  // A busy client is made busy by one or more of the sources, drawn at random
  // unless one source is named
  task automatic set_busy(logic [ClientCount-1:0] busy, int source = -1);
    client_busy = busy;
    for (int s = 0; s < BusySources; s++) busy_source[s] = '0;
    for (int c = 0; c < ClientCount; c++) begin
      if (!busy[c]) continue;
      if (source >= 0) begin
        busy_source[source][c] = 1'b1;
      end else begin
        busy_source[$urandom_range(BusySources - 1)][c] = 1'b1;
        for (int s = 0; s < BusySources; s++) begin
          if ($urandom_range(3) == 0) busy_source[s][c] = 1'b1;
        end
      end
    end
  endtask

  task automatic idle_inputs();
    commit_valid = 1'b0;
    rd_chk_load  = 1'b1;
    rd_chk_valid = 1'b0;
    wr_chk_load  = 1'b1;
    wr_chk_valid = 1'b0;
  endtask

  // One commit attempt, checked against the model
  task automatic commit(int c, bit expect_ok, string what);
    bit model_ok;
    ovf_partition_t old_part;
    @(negedge clk);
    idle_inputs();
    commit_valid  = 1'b1;
    commit_client = ClientWidth'(c);
    #1;
    model_ok = model_commit_ok(c);
    if (model_ok != expect_ok) fail($sformatf("%s: model says %0d", what, model_ok));
    if (commit_ok != expect_ok)
      fail($sformatf("%s: commit_ok %0d, expected %0d", what, commit_ok, expect_ok));
    if (expect_ok) begin
      old_part = model_active[c];
      model_active[c] = stage[c];
      model_window[c] = 1'b1;
      commits_accepted++;
    end else begin
      commits_refused++;
    end
    @(negedge clk);
    commit_valid = 1'b0;
    if (commit_clear != expect_ok) fail($sformatf("%s: commit_clear %0d", what, commit_clear));
    if (expect_ok && (commit_old != old_part || commit_new != stage[c]))
      fail($sformatf("%s: old or new partition wrong", what));
    check_active(what);
  endtask

  task automatic check_active(string what);
    for (int c = 0; c < ClientCount; c++) begin
      if (active[c] != model_active[c])
        fail($sformatf("%s: active partition of client %0d", what, c));
    end
  endtask

  function automatic void set_stage(int c, int first, int last, logic [63:0] base,
                                    logic [63:0] limit);
    stage[c].first = SlotWidth'(first);
    stage[c].last  = SlotWidth'(last);
    stage[c].base  = base;
    stage[c].limit = limit;
  endfunction

  // Access checks loaded into the slots, answered in the next cycle and
  // compared with the model. A slot is sometimes held for a second answer,
  // with other values on its inputs.
  task automatic random_checks();
    int  rc = $urandom_range(3);
    int  wc = $urandom_range(3);
    bit  hold = ($urandom_range(3) == 0);
    @(negedge clk);
    rd_chk_load   = 1'($urandom_range(7) != 0);
    rd_chk_valid  = 1'($urandom_range(1));
    rd_chk_client = ClientWidth'(rc);
    rd_chk_addr   = random_addr(rc);
    rd_chk_last   = rd_chk_addr + 64'($urandom_range(200)) - 64'($urandom_range(1) * 8);
    wr_chk_load   = 1'($urandom_range(7) != 0);
    wr_chk_valid  = 1'($urandom_range(1));
    wr_chk_client = ClientWidth'(wc);
    wr_chk_addr   = random_addr(wc);
    wr_chk_last   = wr_chk_addr + 64'($urandom_range(200));
    @(negedge clk);
    if (hold) begin
      rd_chk_load   = 1'b0;
      wr_chk_load   = 1'b0;
      rd_chk_valid  = 1'($urandom_range(1));
      rd_chk_client = ClientWidth'($urandom_range(3));
      rd_chk_addr   = random_addr(rc);
      wr_chk_valid  = 1'($urandom_range(1));
      wr_chk_client = ClientWidth'($urandom_range(3));
      wr_chk_addr   = random_addr(wc);
      #1;
      check_slots();
      @(negedge clk);
    end
    #1;
    check_slots();
    idle_inputs();
  endtask

  task automatic check_slots();
    bit exp_rd;
    bit exp_wr;
    exp_rd = model_addr_ok(model_rd_slot.client, model_rd_slot.addr, model_rd_slot.last);
    exp_wr = model_addr_ok(model_wr_slot.client, model_wr_slot.addr, model_wr_slot.last);
    if (rd_chk_ok != exp_rd)
      fail($sformatf("read check of client %0d at %h", model_rd_slot.client, model_rd_slot.addr));
    if (wr_chk_ok != exp_wr)
      fail($sformatf("write check of client %0d at %h", model_wr_slot.client, model_wr_slot.addr));
    for (int c = 0; c < ClientCount; c++) begin
      bit exp_rd_refused;
      bit exp_wr_refused;
      exp_rd_refused = model_rd_slot.valid && !exp_rd && model_rd_slot.client == c;
      exp_wr_refused = model_wr_slot.valid && !exp_wr && model_wr_slot.client == c;
      if (read_refused[c] != exp_rd_refused)
        fail($sformatf("read refusal of client %0d: %0d", c, read_refused[c]));
      if (write_refused[c] != exp_wr_refused)
        fail($sformatf("write refusal of client %0d: %0d", c, write_refused[c]));
      faults_expected[c] += int'(exp_rd_refused || exp_wr_refused);
    end
  endtask

  function automatic logic [63:0] random_addr(int c);
    int o = (c < ClientCount) ? c : $urandom_range(ClientCount - 1);
    case ($urandom_range(
      3
    ))
      0: return model_active[o].base + 64'($urandom_range(64)) - 64'(32);
      1: return model_active[o].limit - 64'($urandom_range(200));
      2: return {$urandom, $urandom};
      default: return model_active[o].base + 64'($urandom_range(4096));
    endcase
  endfunction

  function automatic void random_stage(int c);
    int first = $urandom_range(TrackCount + 2);
    int span = $urandom_range(24);
    logic [63:0] base = 64'h1000 * 64'($urandom_range(64));
    logic [63:0] size = 64'h1000 * 64'($urandom_range(8)) - 1;
    if ($urandom_range(9) == 0) base = 64'h100_0000_0000 - 64'h1000;  // limit at or past 2^40
    set_stage(c, first, ($urandom_range(15) == 0) ? first - 1 : first + span, base, ($urandom_range(
              15) == 0) ? base - 1 : base + size);
  endfunction

  // TESTS
  initial begin
    idle_inputs();
    set_busy('0);
    commit_client = '0;
    rd_chk_client = '0;
    rd_chk_addr = '0;
    rd_chk_last = '0;
    wr_chk_client = '0;
    wr_chk_addr = '0;
    wr_chk_last = '0;
    for (int c = 0; c < ClientCount; c++) begin
      stage[c] = '0;
      faults_expected[c] = 0;
      faults_seen[c] = 0;
    end
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Reset partitions, and no window before the first commit
    check_active("reset");
    @(negedge clk);
    rd_chk_valid  = 1'b1;
    rd_chk_client = 1;
    rd_chk_addr   = 64'h0;
    rd_chk_last   = 64'h0;
    @(negedge clk);
    idle_inputs();
    #1;
    if (rd_chk_ok) fail("reset window grants an access");
    if (read_refused != 3'b010 || write_refused != '0) fail("refusal of the reset window");
    faults_expected[1]++;
    @(negedge clk);
    @(negedge clk);
    if (faults_seen[1] != 1) fail("no fault pulse for a refused read");

    // Directed commit cases
    for (int c = 0; c < ClientCount; c++) stage[c] = model_active[c];
    set_stage(0, 0, 20, 64'h1_0000, 64'h1_ffff);
    commit(0, 1'b1, "plain commit");
    set_stage(1, 21, 41, 64'h1_ff00, 64'h2_ffff);
    commit(1, 1'b0, "window overlap");
    set_stage(1, 20, 41, 64'h2_0000, 64'h2_ffff);
    commit(1, 1'b0, "slot overlap");
    set_stage(1, 41, 21, 64'h2_0000, 64'h2_ffff);
    commit(1, 1'b0, "first above last");
    set_stage(1, 21, 64, 64'h2_0000, 64'h2_ffff);
    commit(1, 1'b0, "last past the tracks");
    set_stage(1, 21, 41, 64'h2_0000, 64'h1_ffff);
    commit(1, 1'b0, "base above limit");
    set_stage(1, 21, 41, 64'h2_0000, 64'h100_0000_0000);
    commit(1, 1'b0, "limit past the address space");
    set_stage(1, 21, 41, 64'h2_0000, 64'h2_ffff);
    for (int s = 0; s < BusySources; s++) begin
      set_busy(3'b010, s);
      commit(1, 1'b0, $sformatf("client busy by source %0d", s));
    end
    set_busy(3'b101);
    commit(1, 1'b1, "commit beside busy clients");
    set_busy('0);
    commit(3, 1'b0, "client not built");
    set_stage(2, 42, 63, 64'h0, 64'hffff);
    commit(2, 1'b1, "window at zero beside uncommitted reset windows");
    set_stage(0, 0, 0, 64'h1_0000, 64'h1_0007);
    commit(0, 1'b1, "shrink to one slot");
    $display("directed commits checked");

    // Granted accesses at the edges of a window
    @(negedge clk);
    rd_chk_valid = 1'b1;
    rd_chk_client = 0;
    rd_chk_addr = 64'h1_0000;
    rd_chk_last = 64'h1_0007;
    wr_chk_valid = 1'b1;
    wr_chk_client = 0;
    wr_chk_addr = 64'h1_0000;
    wr_chk_last = 64'h1_0008;
    @(negedge clk);
    idle_inputs();
    #1;
    if (!rd_chk_ok || wr_chk_ok) fail("window edge checks");
    if (read_refused != '0 || write_refused != 3'b001) fail("refusals at the window edge");
    faults_expected[0]++;

    // Random commits and checks
    for (int round = 0; round < RandomRounds; round++) begin
      automatic int c = $urandom_range(3);
      if ($urandom_range(3) == 0) begin
        if (c < ClientCount) random_stage(c);
        set_busy(ClientCount'($urandom_range(7) & $urandom_range(7)));
        commit(c, model_commit_ok(c), "random commit");
        set_busy('0);
      end else begin
        random_checks();
      end
    end
    @(negedge clk);
    idle_inputs();
    repeat (2) @(negedge clk);
    for (int c = 0; c < ClientCount; c++) begin
      if (faults_seen[c] != faults_expected[c]) begin
        fail($sformatf(
             "client %0d: %0d fault pulses, expected %0d", c, faults_seen[c], faults_expected[c]));
      end
    end
    $display("%0d commits accepted, %0d refused, fault pulses %0d %0d %0d", commits_accepted,
             commits_refused, faults_seen[0], faults_seen[1], faults_seen[2]);
    if (commits_accepted < 50 || commits_refused < 50) fail("too few commits of one kind");

    // Reset in the middle restores the reset partitions
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    check_active("second reset");

    finish_test();
  end

endmodule
