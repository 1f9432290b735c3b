// Unit testbench of the APB register pages with two clients built.
module tb_apb_regs;
  import ovf_pkg::*, ovf_bus_pkg::*;

  localparam ovf_cfg_t Cfg = '{
    Clients: 2,
    Tracks: 128,
    Detections: 512,
    Lanes: 8,
    DescQueueDepth: 4,
    ComplQueueDepth: 4,
    AxiAddrWidth: 40,
    AxiIdWidth: 4
  };

  localparam int unsigned ClientCount = Cfg.Clients;
  localparam int unsigned WatchdogCycles = 20_000;
  localparam int unsigned ErrorLines = 0;  // every error is printed
  localparam logic [2:0] Privileged = 3'b001;
  localparam logic [2:0] User = 3'b000;

  logic                               clk;
  logic                               rst_n;

  ovf_apb_req_t                       apb_req;
  ovf_apb_rsp_t                       apb_rsp;
  logic                               global_enable;
  logic            [            15:0] quantum;
  logic            [             3:0] weight          [ClientCount];
  ovf_partition_t                     stage           [ClientCount];
  ovf_partition_t                     active          [ClientCount];
  logic                               commit_valid;
  logic            [ ClientWidth-1:0] commit_client;
  logic            [ ClientCount-1:0] commit_ready;
  logic            [ ClientCount-1:0] guard_fault;
  logic            [ ClientCount-1:0] track_fault;
  logic            [ ClientCount-1:0] client_enable;
  logic            [ ClientCount-1:0] soft_reset;
  logic            [ ClientCount-1:0] soft_reset_busy;
  logic            [ ClientCount-1:0] frame_busy;
  logic            [ ClientCount-1:0] push_valid;
  ovf_desc_entry_t                    push_entry;
  logic            [ ClientCount-1:0] push_ok;
  logic            [ ClientCount-1:0] compl_valid;
  ovf_compl_t                         compl_head      [ClientCount];
  logic            [ ClientCount-1:0] compl_pop;
  logic            [ ClientCount-1:0] irq_enable;
  logic            [ ClientCount-1:0] irq_clear;
  logic            [ ClientCount-1:0] irq_status;
  logic            [             2:0] desc_level      [ClientCount];
  logic            [             2:0] compl_level     [ClientCount];
  logic            [CounterWidth-1:0] frames          [ClientCount];
  logic            [CounterWidth-1:0] engine_cycles   [ClientCount];

  ovf_apb_regs #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .apb_req_i        (apb_req),
    .apb_rsp_o        (apb_rsp),
    .global_enable_o  (global_enable),
    .quantum_o        (quantum),
    .weight_o         (weight),
    .stage_o          (stage),
    .active_i         (active),
    .commit_valid_o   (commit_valid),
    .commit_client_o  (commit_client),
    .commit_ready_i   (commit_ready),
    .guard_fault_i    (guard_fault),
    .track_fault_i    (track_fault),
    .client_enable_o  (client_enable),
    .soft_reset_o     (soft_reset),
    .soft_reset_busy_i(soft_reset_busy),
    .frame_busy_i     (frame_busy),
    .push_valid_o     (push_valid),
    .push_entry_o     (push_entry),
    .push_ok_i        (push_ok),
    .compl_valid_i    (compl_valid),
    .compl_head_i     (compl_head),
    .compl_pop_o      (compl_pop),
    .irq_enable_o     (irq_enable),
    .irq_clear_o      (irq_clear),
    .irq_status_i     (irq_status),
    .desc_level_i     (desc_level),
    .compl_level_i    (compl_level),
    .frames_i         (frames),
    .engine_cycles_i  (engine_cycles)
  );

  // CLOCK, WATCHDOG AND ERRORS
  `include "ovf_tb_unit_common.svh"

  // APB REQUESTER
  // Inputs change after the falling edge and the response is sampled just
  // before the rising edge that ends the access phase. A transfer starts on
  // the falling edge it is called at and returns on the falling edge that
  // ends its access phase, where the next transfer can start at once.
  logic            [ClientCount-1:0] seen_push;
  logic            [ClientCount-1:0] seen_pop;
  logic            [ClientCount-1:0] seen_clear;
  logic                              seen_commit;
  logic            [ClientWidth-1:0] seen_commit_client;
  ovf_desc_entry_t                   seen_entry;
  event                              setup_begins;
  event                              access_begins;

  task automatic transfer(input logic write, input logic [31:0] addr, input logic [31:0] wdata,
                          input logic [2:0] prot, output logic [31:0] rdata, output logic slverr);
    apb_req.paddr   = addr;
    apb_req.pwrite  = write;
    apb_req.pwdata  = wdata;
    apb_req.pprot   = prot;
    apb_req.pstrb   = write ? 4'hf : 4'h0;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    ->setup_begins;
    @(negedge clk);
    apb_req.penable = 1'b1;
    ->access_begins;
    #4;
    if (!apb_rsp.pready) fail("PREADY low in the access phase");
    rdata              = apb_rsp.prdata;
    slverr             = apb_rsp.pslverr;
    seen_push          = push_valid;
    seen_entry         = push_entry;
    seen_pop           = compl_pop;
    seen_clear         = irq_clear;
    seen_commit        = commit_valid;
    seen_commit_client = commit_client;
    @(negedge clk);
  endtask

  task automatic access(input logic write, input logic [31:0] addr, input logic [31:0] wdata,
                        input logic [2:0] prot, output logic [31:0] rdata, output logic slverr);
    @(negedge clk);
    transfer(write, addr, wdata, prot, rdata, slverr);
    apb_req = '0;
  endtask

  task automatic write_reg(logic [31:0] addr, logic [31:0] wdata, bit expect_error = 1'b0,
                           logic [2:0] prot = Privileged);
    logic [31:0] rdata;
    logic        slverr;
    access (1'b1, addr, wdata, prot, rdata, slverr);
    if (slverr != expect_error)
      fail($sformatf("write %h: PSLVERR %0d, expected %0d", addr, slverr, expect_error));
  endtask

  task automatic read_reg(logic [31:0] addr, logic [31:0] expected, bit expect_error = 1'b0);
    logic [31:0] rdata;
    logic        slverr;
    access (1'b0, addr, '0, User, rdata, slverr);
    if (slverr != expect_error)
      fail($sformatf("read %h: PSLVERR %0d, expected %0d", addr, slverr, expect_error));
    if (!expect_error && rdata != expected)
      fail($sformatf("read %h: %h, expected %h", addr, rdata, expected));
  endtask

  // Strobes and the response only in an access phase
  always @(posedge clk) begin
    if (rst_n && !(apb_req.psel && apb_req.penable)) begin
      if (push_valid != '0 || compl_pop != '0 || irq_clear != '0 || commit_valid)
        fail("strobe outside an access phase");
      if (apb_rsp.pslverr || apb_rsp.prdata != '0) fail("response outside an access phase");
    end
  end

  function automatic logic [31:0] page(int c);
    return 32'(ClientPageBase) * 32'(c + 1);
  endfunction

  // Offsets of the ten parameters and their reset values
  localparam logic [11:0] ParamOffset[10] = '{
    RegVarRange,
    RegVarAzimuth,
    RegVarDoppler,
    RegQ,
    RegGamma,
    RegP0Pos,
    RegP0Vel,
    RegP0Acc,
    RegRMin,
    RegRMax
  };
  localparam logic [31:0] ParamReset[10] = '{
    32'h3c23d70a,
    32'h38d1b717,
    32'h3c23d70a,
    32'h3f800000,
    32'h41800000,
    32'h3f800000,
    32'h41c80000,
    32'h40800000,
    32'h3f800000,
    32'h43480000
  };

  // TESTS
  initial begin
    logic [31:0] rdata;
    logic        slverr;

    apb_req = '0;
    commit_ready = '1;
    guard_fault = '0;
    track_fault = '0;
    soft_reset_busy = '0;
    frame_busy = '0;
    push_ok = '1;
    compl_valid = '0;
    irq_status = '0;
    for (int c = 0; c < ClientCount; c++) begin
      active[c] = '{
        first: 9'(c * 10),
        last: 9'(c * 10 + 5),
        base: 64'h1_0000_1000 * 64'(c + 1),
        limit: 64'h2_0000_0000 + 64'(c)
      };
      compl_head[c] = '0;
      desc_level[c] = '0;
      compl_level[c] = '0;
      frames[c] = 32'h1000 + 32'(c);
      engine_cycles[c] = 32'h2000 + 32'(c);
    end
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    if (apb_rsp.pready) fail("PREADY high in reset");
    rst_n = 1'b1;

    // First cycle after reset answers
    apb_req.paddr = 32'(RegId);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b1;
    #4;
    if (!apb_rsp.pready || apb_rsp.prdata != OvfIdValue)
      fail("no answer in the first cycle after reset");
    @(negedge clk);
    apb_req = '0;

    // Reset values of the global page
    read_reg(32'(RegId), OvfIdValue);
    read_reg(32'(RegSizes), 32'h0000_0802);
    read_reg(32'(RegSizes2), 32'h0200_0080);
    read_reg(32'(RegEnable), 0);
    read_reg(32'(RegQuantum), 128);
    read_reg(32'(RegFault), 0);
    read_reg(32'(RegCommit), 0);
    for (int c = 0; c < ClientCount; c++) begin
      automatic logic [31:0] stage_block = 32'(RegStageBase) + 32'(c) * 32'h20;
      automatic logic [31:0] active_block = 32'(RegActiveBase) + 32'(c) * 32'h20;
      read_reg(32'(RegWeightBase) + 32'(4 * c), 1);
      read_reg(stage_block + 0, 32'(c * 64));
      read_reg(stage_block + 4, 32'(c * 64 + 63));
      for (int w = 2; w < 6; w++) read_reg(stage_block + 32'(4 * w), 0);
      read_reg(active_block + 0, 32'(active[c].first));
      read_reg(active_block + 4, 32'(active[c].last));
      read_reg(active_block + 8, active[c].base[31:0]);
      read_reg(active_block + 12, active[c].base[63:32]);
      read_reg(active_block + 16, active[c].limit[31:0]);
      read_reg(active_block + 20, active[c].limit[63:32]);
    end
    if (global_enable || quantum != 128 || weight[1] != 1) fail("global outputs at reset");

    // Reset values of the client pages
    for (int c = 0; c < ClientCount; c++) begin
      read_reg(page(c) + 32'(RegCtrl), 0);
      read_reg(page(c) + 32'(RegStatus), 0);
      read_reg(page(c) + 32'(RegDescLo), 0);
      read_reg(page(c) + 32'(RegDescHi), 0);
      for (int w = 0; w < 6; w++) read_reg(page(c) + 32'(RegComplBase) + 32'(4 * w), 0);
      read_reg(page(c) + 32'(RegComplPop), 0);
      read_reg(page(c) + 32'(RegIrqStatus), 0);
      read_reg(page(c) + 32'(RegIrqEnable), 0);
      read_reg(page(c) + 32'(RegEngineCycles), engine_cycles[c]);
      read_reg(page(c) + 32'(RegFrames), frames[c]);
      read_reg(page(c) + 32'(RegRefused), 0);
      for (int p = 0; p < 10; p++) read_reg(page(c) + 32'(ParamOffset[p]), ParamReset[p]);
      read_reg(page(c) + 32'(RegMnk), 32'h332);
    end
    $display("reset values checked");

    // Global writes
    write_reg(32'(RegEnable), 32'hffff_ffff);
    read_reg(32'(RegEnable), 1);
    if (!global_enable) fail("global enable output");
    write_reg(32'(RegQuantum), 32'h0001_0200);
    read_reg(32'(RegQuantum), 32'h0200);
    write_reg(32'(RegQuantum), 32'h0001_0000, 1'b1);
    read_reg(32'(RegQuantum), 32'h0200);
    write_reg(32'(RegWeightBase) + 4, 32'h0000_001f);
    read_reg(32'(RegWeightBase) + 4, 32'hf);
    write_reg(32'(RegWeightBase) + 4, 32'h0000_0010, 1'b1);
    read_reg(32'(RegWeightBase) + 4, 32'hf);
    if (weight[1] != 4'hf) fail("weight output");
    write_reg(32'(RegStageBase) + 32'h20 + 0, 32'hffff_ffff);
    write_reg(32'(RegStageBase) + 32'h20 + 8, 32'h1234_5678);
    write_reg(32'(RegStageBase) + 32'h20 + 12, 32'h0000_00ab);
    write_reg(32'(RegStageBase) + 32'h20 + 16, 32'h9abc_def0);
    write_reg(32'(RegStageBase) + 32'h20 + 20, 32'h0000_00cd);
    read_reg(32'(RegStageBase) + 32'h20 + 0, 32'h1ff);
    if (stage[1].first != 9'h1ff || stage[1].base != 64'hab_1234_5678 || stage[1].limit != 64'hcd_9abc_def0)
      fail("stage output");

    // Unprivileged writes to the global page change nothing
    write_reg(32'(RegEnable), 0, 1'b1, User);
    read_reg(32'(RegEnable), 1);
    write_reg(32'(RegQuantum), 5, 1'b1, User);
    write_reg(32'(RegCommit), 0, 1'b1, User);
    if (seen_commit) fail("unprivileged commit");

    // Read-only and unmapped offsets
    write_reg(32'(RegId), 0, 1'b1);
    write_reg(32'(RegSizes), 0, 1'b1);
    write_reg(32'(RegActiveBase), 0, 1'b1);
    read_reg(32'h01c, 0, 1'b1);
    read_reg(32'h002, 0, 1'b1);
    read_reg(32'(RegWeightBase) + 8, 0, 1'b1);  // client 2 is not built
    read_reg(32'(RegStageBase) + 32'h18, 0, 1'b1);  // seventh word of a block
    read_reg(32'(RegStageBase) + 32'h40, 0, 1'b1);  // client 2 is not built
    read_reg(32'(RegActiveBase) + 32'h40, 0, 1'b1);
    read_reg(32'h300, 0, 1'b1);
    read_reg(page(2) + 32'(RegCtrl), 0, 1'b1);
    read_reg(32'h7000, 0, 1'b1);
    read_reg(page(0) + 32'h06c, 0, 1'b1);
    read_reg(page(0) + 32'h011, 0, 1'b1);
    write_reg(page(0) + 32'(RegStatus), 0, 1'b1);
    write_reg(page(0) + 32'(RegComplBase), 0, 1'b1);
    write_reg(page(0) + 32'(RegEngineCycles), 0, 1'b1);
    write_reg(page(0) + 32'(RegFrames), 0, 1'b1);
    write_reg(page(0) + 32'(RegRefused), 0, 1'b1);
    write_reg(page(2) + 32'(RegCtrl), 1, 1'b1);
    // The decode ignores PADDR above bit 14
    read_reg(32'h8000 + 32'(RegId), OvfIdValue);
    $display("access errors checked");

    // Commit
    write_reg(32'(RegCommit), 1);
    if (!seen_commit || seen_commit_client != 1) fail("commit not passed on");
    write_reg(32'(RegCommit), 2, 1'b1);
    if (seen_commit) fail("commit of a client not built");
    write_reg(32'(RegCommit), 32'h1_0001, 1'b1);
    commit_ready = '0;
    write_reg(32'(RegCommit), 0, 1'b1);
    commit_ready = '1;

    // Fault status from either checker, a set beside a clear stays set
    @(negedge clk);
    guard_fault = 2'b01;
    track_fault = 2'b10;
    @(negedge clk);
    guard_fault = '0;
    track_fault = '0;
    read_reg(32'(RegFault), 3);
    write_reg(32'(RegFault), 1);
    read_reg(32'(RegFault), 2);
    write_reg(32'(RegFault), 2);
    @(negedge clk);
    guard_fault = 2'b10;
    track_fault = 2'b01;
    @(negedge clk);
    guard_fault = '0;
    track_fault = '0;
    read_reg(32'(RegFault), 3);
    write_reg(32'(RegFault), 3);
    read_reg(32'(RegFault), 0);
    fork
      write_reg(32'(RegFault), 2);
      begin
        @(negedge clk);
        @(negedge clk);
        guard_fault = 2'b10;
        @(negedge clk);
        guard_fault = '0;
      end
    join
    read_reg(32'(RegFault), 2);
    write_reg(32'(RegFault), 2);
    fork
      write_reg(32'(RegFault), 2);
      begin
        @(negedge clk);
        @(negedge clk);
        track_fault = 2'b10;
        @(negedge clk);
        track_fault = '0;
      end
    join
    read_reg(32'(RegFault), 2);

    // Client registers, unprivileged
    for (int c = 0; c < ClientCount; c++) begin
      write_reg(page(c) + 32'(RegCtrl), 32'hffff_fffd, 1'b0, User);
      read_reg(page(c) + 32'(RegCtrl), 1);
      write_reg(page(c) + 32'(RegIrqEnable), 32'hffff_ffff, 1'b0, User);
      read_reg(page(c) + 32'(RegIrqEnable), 1);
      for (int p = 0; p < 10; p++) begin
        write_reg(page(c) + 32'(ParamOffset[p]), 32'h4000_0000 + 32'(p * 16 + c), 1'b0, User);
      end
      write_reg(page(c) + 32'(RegMnk), 32'hffff_f456, 1'b0, User);
      read_reg(page(c) + 32'(RegMnk), 32'h456);
      write_reg(page(c) + 32'(RegDescLo), 32'hdead_0040 + 32'(c), 1'b0, User);
      read_reg(page(c) + 32'(RegDescLo), 32'hdead_0040 + 32'(c));
    end
    if (client_enable != 2'b11 || irq_enable != 2'b11) fail("client outputs");

    // Push with the parameter copy
    write_reg(page(1) + 32'(RegDescHi), 32'h0000_0077, 1'b0, User);
    if (seen_push != 2'b10) fail("push strobe");
    if (seen_entry.addr != 64'h77_dead_0041) fail("push address");
    if (seen_entry.params.var_range != 32'h4000_0001 || seen_entry.params.r_max != 32'h4000_0091
        || seen_entry.params.m != 4'h6 || seen_entry.params.n != 4'h5 || seen_entry.params.k != 4'h4)
      fail("push parameters");
    read_reg(page(1) + 32'(RegDescHi), 32'h77);
    push_ok = 2'b01;
    write_reg(page(1) + 32'(RegDescHi), 32'h0000_0088, 1'b1, User);
    read_reg(page(1) + 32'(RegDescHi), 32'h88);
    read_reg(page(1) + 32'(RegRefused), 1);
    read_reg(page(0) + 32'(RegRefused), 0);
    push_ok = 2'b11;

    // Completion words, pop and interrupt clear
    compl_valid = 2'b01;
    compl_head[0] = '{
      tag: 32'hcafe_f00d,
      status: StatusBudget,
      det_read_error: 1'b1,
      out_write_error: 1'b0,
      out_overflow: 1'b1,
      records: 16'h0102,
      rejected: 16'h0304,
      births_dropped: 16'h0506,
      npd_deleted: 16'h0708,
      below_rmin: 16'h090a,
      births: 16'h0b0c,
      charge: 32'h1234_5678
    };
    read_reg(page(0) + 32'(RegComplBase) + 0, 32'hcafe_f00d);
    read_reg(page(0) + 32'(RegComplBase) + 4, 32'h8000_0504);
    read_reg(page(0) + 32'(RegComplBase) + 8, 32'h0304_0102);
    read_reg(page(0) + 32'(RegComplBase) + 12, 32'h0506_0b0c);
    read_reg(page(0) + 32'(RegComplBase) + 16, 32'h090a_0708);
    read_reg(page(0) + 32'(RegComplBase) + 20, 32'h1234_5678);
    read_reg(page(1) + 32'(RegComplBase) + 4, 0);
    write_reg(page(0) + 32'(RegComplPop), 0, 1'b0, User);
    if (seen_pop != 2'b01) fail("completion pop");
    write_reg(page(0) + 32'(RegIrqStatus), 0, 1'b0, User);
    if (seen_clear != '0) fail("clear without a one");
    write_reg(page(1) + 32'(RegIrqStatus), 1, 1'b0, User);
    if (seen_clear != 2'b10) fail("interrupt clear");

    // Status word
    irq_status = 2'b01;
    frame_busy = 2'b01;
    desc_level[0] = 3'd3;
    compl_level[0] = 3'd4;
    read_reg(page(0) + 32'(RegStatus), 32'h0000_1431);
    read_reg(page(0) + 32'(RegIrqStatus), 1);
    irq_status = '0;
    frame_busy = '0;

    // Soft reset: pulse, busy readback, refused push, no second pulse
    write_reg(page(0) + 32'(RegCtrl), 32'h3, 1'b0, User);
    if (soft_reset != 2'b01) fail("soft reset pulse");
    soft_reset_busy = 2'b01;
    read_reg(page(0) + 32'(RegStatus), 32'h0000_0432);
    write_reg(page(0) + 32'(RegCtrl), 32'h3, 1'b0, User);
    read_reg(page(0) + 32'(RegCtrl), 3);
    if (soft_reset != '0) fail("second soft reset pulse while busy");
    soft_reset_busy = '0;
    read_reg(page(0) + 32'(RegCtrl), 1);

    // The next access is a push, refused because frame control reports busy
    // from the cycle after the pulse
    write_reg(page(1) + 32'(RegCtrl), 32'h3, 1'b0, User);
    soft_reset_busy = 2'b10;
    apb_req.paddr = page(1) + 32'(RegDescHi);
    apb_req.pwrite = 1'b1;
    apb_req.psel = 1'b1;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #4;
    if (!apb_rsp.pslverr || push_valid != '0) fail("push accepted beside a soft reset");
    @(negedge clk);
    apb_req = '0;
    soft_reset_busy = '0;
    read_reg(page(1) + 32'(RegRefused), 2);

    // Back-to-back transfers, each setup phase right after an access phase
    @(negedge clk);
    transfer(1'b1, 32'(RegQuantum), 32'h0000_0345, Privileged, rdata, slverr);
    transfer(1'b0, 32'(RegQuantum), '0, User, rdata, slverr);
    if (slverr || rdata != 32'h345) fail("QUANTUM read right after its write");
    transfer(1'b1, page(0) + 32'(RegDescLo), 32'h0000_1c40, User, rdata, slverr);
    transfer(1'b1, page(0) + 32'(RegDescHi), 32'h0000_0012, User, rdata, slverr);
    if (slverr || seen_push != 2'b01 || seen_entry.addr != 64'h12_0000_1c40)
      fail("push right after DESC_LO");
    push_ok = 2'b10;
    transfer(1'b1, page(0) + 32'(RegDescHi), 32'h0000_0013, User, rdata, slverr);
    if (!slverr) fail("refused push right after a push");
    push_ok = 2'b11;
    transfer(1'b0, page(0) + 32'(RegRefused), '0, User, rdata, slverr);
    if (slverr || rdata != 1) fail("REFUSED read right after a refused push");
    transfer(1'b1, page(0) + 32'(RegComplPop), '0, User, rdata, slverr);
    if (slverr || seen_pop != 2'b01 || seen_clear != '0) fail("pop right after a read");
    transfer(1'b1, page(0) + 32'(RegIrqStatus), 1, User, rdata, slverr);
    if (slverr || seen_clear != 2'b01 || seen_pop != '0) fail("clear right after a pop");
    transfer(1'b1, page(1) + 32'(RegIrqEnable), 0, User, rdata, slverr);
    transfer(1'b0, page(1) + 32'(RegIrqEnable), '0, User, rdata, slverr);
    if (slverr || rdata != 0 || irq_enable != 2'b01) fail("IRQ_ENABLE read right after its write");
    transfer(1'b1, page(1) + 32'(RegIrqEnable), 1, User, rdata, slverr);

    // Soft reset, then a push at once. The pulse falls on the push's setup
    // phase and frame control reports busy from its access phase.
    transfer(1'b1, page(1) + 32'(RegCtrl), 32'h3, User, rdata, slverr);
    fork
      transfer(1'b1, page(1) + 32'(RegDescHi), 32'h0000_0099, User, rdata, slverr);
      begin
        #4;
        if (soft_reset != 2'b10) fail("soft reset pulse in the next setup phase");
        @(access_begins);
        soft_reset_busy = 2'b10;
      end
    join
    if (!slverr || seen_push != '0) fail("push right after a soft reset");
    transfer(1'b0, page(1) + 32'(RegStatus), '0, User, rdata, slverr);
    if (slverr || rdata != 32'h2) fail("STATUS right after a soft reset");
    transfer(1'b0, page(1) + 32'(RegRefused), '0, User, rdata, slverr);
    if (slverr || rdata != 3) fail("REFUSED right after a push beside a soft reset");
    apb_req = '0;
    soft_reset_busy = '0;

    // Commit, then a read of the committed partition at once. The guard
    // takes the new partition on the edge that ends the commit.
    @(negedge clk);
    fork
      transfer(1'b1, 32'(RegCommit), 1, Privileged, rdata, slverr);
      begin
        @(access_begins);
        @(posedge clk);
        #1;
        active[1].first = 9'd77;
      end
    join
    if (slverr || !seen_commit || seen_commit_client != 1) fail("commit before the ACTIVE read");
    transfer(1'b0, 32'(RegActiveBase) + 32'h20, '0, User, rdata, slverr);
    if (slverr || rdata != 77) fail("ACTIVE read right after a commit");
    apb_req = '0;
    $display("back-to-back transfers checked");

    // Status inputs change on the falling edge that begins the access
    // phase, and a read returns their value there
    fork
      read_reg(page(1) + 32'(RegFrames), 32'h5a5a_0f0f);
      begin
        @(access_begins);
        frames[1] = 32'h5a5a_0f0f;
      end
    join
    fork
      read_reg(page(0) + 32'(RegEngineCycles), 32'h0f0f_5a5a);
      begin
        @(access_begins);
        engine_cycles[0] = 32'h0f0f_5a5a;
      end
    join
    desc_level[1] = 3'd0;
    compl_level[1] = 3'd0;
    fork
      read_reg(page(1) + 32'(RegStatus), 32'h0000_1211);
      begin
        @(access_begins);
        irq_status = 2'b10;
        frame_busy = 2'b10;
        desc_level[1] = 3'd1;
        compl_level[1] = 3'd2;
      end
    join
    fork
      read_reg(page(1) + 32'(RegIrqStatus), 0);
      begin
        @(access_begins);
        irq_status = '0;
      end
    join
    frame_busy = '0;
    fork
      read_reg(page(0) + 32'(RegCtrl), 3);
      begin
        @(access_begins);
        soft_reset_busy = 2'b01;
      end
    join
    soft_reset_busy = '0;
    fork
      read_reg(32'(RegFault), 3);
      begin
        @(setup_begins);
        guard_fault = 2'b01;
        @(access_begins);
        guard_fault = '0;
      end
    join
    write_reg(32'(RegFault), 3);
    read_reg(32'(RegFault), 0);

    // A completion posted on the edge that ends the setup phase, a change of
    // the head and a queue that empties
    compl_head[1] = compl_head[0];
    compl_head[1].tag = 32'h0bad_cafe;
    fork
      read_reg(page(1) + 32'(RegComplBase), 32'h0bad_cafe);
      begin
        @(access_begins);
        compl_valid = 2'b11;
      end
    join
    fork
      read_reg(page(1) + 32'(RegComplBase) + 20, 32'h0000_0777);
      begin
        @(access_begins);
        compl_head[1].charge = 32'h0000_0777;
      end
    join
    fork
      read_reg(page(1) + 32'(RegComplBase) + 4, 0);
      begin
        @(access_begins);
        compl_valid = 2'b01;
      end
    join
    $display("status reads checked");

    // Refusals decided in the access phase
    fork
      write_reg(page(0) + 32'(RegDescHi), 32'h21, 1'b1, User);
      begin
        @(access_begins);
        push_ok = 2'b10;
      end
    join
    push_ok = 2'b10;
    fork
      write_reg(page(0) + 32'(RegDescHi), 32'h22, 1'b0, User);
      begin
        @(access_begins);
        push_ok = 2'b11;
      end
    join
    if (seen_push != 2'b01 || seen_entry.addr != 64'h22_0000_1c40) fail("push accepted late");
    fork
      write_reg(page(0) + 32'(RegDescHi), 32'h23, 1'b1, User);
      begin
        @(access_begins);
        soft_reset_busy = 2'b01;
      end
    join
    if (seen_push != '0) fail("push beside a soft reset that began late");
    soft_reset_busy = '0;
    read_reg(page(0) + 32'(RegRefused), 3);
    fork
      write_reg(32'(RegCommit), 0, 1'b1);
      begin
        @(access_begins);
        commit_ready = 2'b10;
      end
    join
    if (seen_commit) fail("commit refused late");
    commit_ready = 2'b10;
    fork
      write_reg(32'(RegCommit), 0, 1'b0);
      begin
        @(access_begins);
        commit_ready = 2'b11;
      end
    join
    if (!seen_commit || seen_commit_client != 0) fail("commit accepted late");
    $display("refusals checked");

    // Reset in the middle restores the reset values
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    read_reg(32'(RegQuantum), 128);
    read_reg(page(0) + 32'(RegMnk), 32'h332);
    read_reg(page(1) + 32'(RegRefused), 0);

    // A read set up in the last cycle of reset is answered in the first
    // cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    apb_req.paddr = 32'(RegSizes);
    apb_req.psel  = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    apb_req.penable = 1'b1;
    #4;
    if (!apb_rsp.pready || apb_rsp.pslverr || apb_rsp.prdata != 32'h0000_0802)
      fail("read set up in reset");
    @(negedge clk);
    apb_req = '0;

    // A write whose access phase waits on reset completes in the first cycle
    // after it
    rst_n = 1'b0;
    apb_req.paddr  = 32'(RegQuantum);
    apb_req.pwrite = 1'b1;
    apb_req.pwdata = 32'h0000_0077;
    apb_req.pprot  = Privileged;
    apb_req.psel   = 1'b1;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #4;
    if (apb_rsp.pready) fail("PREADY high in reset");
    @(negedge clk);
    rst_n = 1'b1;
    #4;
    if (!apb_rsp.pready || apb_rsp.pslverr) fail("write held over reset");
    @(negedge clk);
    apb_req = '0;
    read_reg(32'(RegQuantum), 32'h77);

    finish_test();
  end

endmodule
