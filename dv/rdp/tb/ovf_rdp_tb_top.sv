// Command-driven top-level testbench of the range-Doppler engine.
module ovf_rdp_tb_top
  import ovf_bus_pkg::*, ovf_rdp_pkg::*;
();

  localparam realtime ClockPeriod = 12.5ns;
  localparam int unsigned PowerOnCycles = 8;
  localparam int unsigned PollCycles = 16;
  localparam int unsigned MaxErrors = 20;
  localparam logic [2:0] ProtPrivileged = 3'b001;
  localparam logic [3:0] StrbAll = 4'hf;
  localparam longint unsigned DefaultMaxCycles = 2_000_000;

  // Register fields used by the bench itself
  localparam int unsigned StatusBusyBit = 0;
  localparam int unsigned StatusSoftResetBit = 1;
  localparam int unsigned StatusQueuedLsb = 8;
  localparam int unsigned StatusWaitingLsb = 12;
  localparam logic [31:0] IrqAll = 32'h3;

  // CLOCK, RESET AND DUT
  logic         clk;
  logic         rst_n;
  logic         irq;
  ovf_apb_req_t apb_req;
  ovf_apb_rsp_t apb_rsp;
  ovf_axi_req_t axi_req;
  ovf_axi_rsp_t axi_rsp;
  ovf_axi_req_t mem_req;
  ovf_axi_rsp_t mem_rsp;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

`ifdef RDP_BUILD_SMALL
  ovf_rdp_build_small u_dut (
`elsif RDP_BUILD_LARGE
  ovf_rdp_build_large u_dut (
`else
  ovf_rdp_top #(
      .Cfg      (RdpDefaultCfg),
      .apb_req_t(ovf_apb_req_t),
      .apb_rsp_t(ovf_apb_rsp_t),
      .axi_req_t(ovf_axi_req_t),
      .axi_rsp_t(ovf_axi_rsp_t)
  ) u_dut (
`endif
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .irq_o    (irq)
  );

  ovf_tb_apb #(
      .req_t(ovf_apb_req_t),
      .rsp_t(ovf_apb_rsp_t)
  ) u_apb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  ovf_rdp_tb_whold #(
      .axi_req_t(ovf_axi_req_t),
      .axi_rsp_t(ovf_axi_rsp_t)
  ) u_whold (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .dut_req_i(axi_req),
      .dut_rsp_o(axi_rsp),
      .mem_req_o(mem_req),
      .mem_rsp_i(mem_rsp)
  );

  ovf_tb_axi_mem #(
      .axi_req_t(ovf_axi_req_t),
      .axi_rsp_t(ovf_axi_rsp_t)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (mem_req),
      .rsp_o (mem_rsp)
  );

  ovf_rdp_tb_monitor #(
      .apb_req_t(ovf_apb_req_t),
      .apb_rsp_t(ovf_apb_rsp_t),
      .axi_req_t(ovf_axi_req_t),
      .axi_rsp_t(ovf_axi_rsp_t)
  ) u_mon (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_i(apb_rsp),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp),
      .irq_i    (irq)
  );

  // The bench updates its own bookkeeping with blocking assignments on the
  // clock edge on purpose, and drives rst_n both ways by design.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off SYNCASYNCNET */

  // LOG AND FAILURES
  int              log_fd;
  int              failures;
  int              reported;
  longint unsigned max_cycles;
  int              line_number;
  string           cmd_path;

  function automatic longint unsigned cycle();
    return u_mon.cycle;
  endfunction

  function automatic void log_line(string text);
    if (log_fd != 0) $fdisplay(log_fd, "%s", text);
  endfunction

  function automatic void fail(string reason);
    failures++;
    log_line($sformatf("FAIL %s", reason));
    $display("[%0t] cycle %0d FAIL %s", $time, cycle(), reason);
  endfunction

  function automatic int checker_errors();
    return u_mon.errors + u_apb.errors + u_mem.errors;
  endfunction

  function automatic string checker_message();
    if (u_mon.errors != 0) return u_mon.last_error;
    if (u_mem.errors != 0) return u_mem.last_error;
    return u_apb.last_error;
  endfunction

  task automatic finish_run();
    u_mon.summary();
    log_line($sformatf("LMAX %0d", u_mon.latency_max));
    log_line($sformatf("WHELD %0d", u_whold.held_cycles));
    log_line($sformatf("END %0d", cycle()));
    if (failures == 0) begin
      log_line("PASS");
      $display("PASS %s (%0d cycles)", cmd_path, cycle());
      $fclose(log_fd);
      $finish;
    end else begin
      log_line("FAIL end");
      $fclose(log_fd);
      $fatal(1, "FAIL %s (%0d failures)", cmd_path, failures);
    end
  endtask

  // Checker errors go into the log as they happen, and a flood stops the run.
  always @(posedge clk) begin
    if (checker_errors() > reported) begin
      reported = checker_errors();
      fail($sformatf("checker: %s", checker_message()));
      if (failures > MaxErrors) begin
        log_line("FAIL too many errors");
        $fclose(log_fd);
        $fatal(1, "FAIL %s (too many errors)", cmd_path);
      end
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle() >= max_cycles) begin
      fail($sformatf("watchdog at cycle %0d (line %0d)", cycle(), line_number));
      $fclose(log_fd);
      $fatal(1, "FAIL %s (watchdog)", cmd_path);
    end
  end

  // REGISTER ACCESS
  task automatic reg_write(input logic [11:0] offset, input logic [31:0] data, output logic slverr);
    u_apb.write(32'(offset), data, StrbAll, ProtPrivileged, slverr);
  endtask

  task automatic reg_read(input logic [11:0] offset, output logic [31:0] data, output logic slverr);
    u_apb.read(32'(offset), ProtPrivileged, data, slverr);
  endtask

  // INTERRUPT LOG AND COMPLETION COLLECTOR
  bit          collect_on;
  bit          in_reset;
  int unsigned completions;
  logic        irq_q;

  always @(posedge clk) begin
    if (rst_n && irq === 1'b1 && irq_q !== 1'b1) log_line($sformatf("IRQ %0d", cycle()));
    irq_q = irq;
  end

  task automatic pop_one();
    logic [31:0] words [ComplWords];
    logic        slverr;
    string       text;
    for (int w = 0; w < ComplWords; w++) begin
      reg_read(RegComplBase + 12'(4 * w), words[w], slverr);
      if (slverr) fail("collector: completion read refused");
    end
    reg_write(RegComplPop, 32'h1, slverr);
    if (slverr) fail("collector: pop refused");
    text = $sformatf("COMPL %0d", cycle());
    foreach (words[w]) text = {text, $sformatf(" 0x%08x", words[w])};
    log_line(text);
    completions++;
  endtask

  task automatic drain();
    logic [31:0] status;
    logic        slverr;

    reg_write(RegIrqStatus, IrqAll, slverr);
    if (slverr) fail("collector: IRQ_STATUS write refused");
    forever begin
      reg_read(RegStatus, status, slverr);
      if (slverr) fail("collector: STATUS read refused");
      if (status[StatusWaitingLsb+:4] == '0 || in_reset) break;
      pop_one();
    end
  endtask

  initial begin
    wait (rst_n === 1'b1);
    forever begin
      @(posedge clk);
      if (collect_on && !in_reset && rst_n && irq === 1'b1) drain();
    end
  end

  // BURST WATCH
  bit          watch_read;
  bit          watch_overlap;  // any burst touching the range, not only one starting in it
  logic [39:0] watch_low;
  logic [39:0] watch_high;
  bit          watch_hit;
  int unsigned writes_sent;
  int unsigned writes_answered;

  function automatic bit watched(input ovf_axi_ax_t ax);
    logic [40:0] last_byte;
    last_byte = 41'(ax.addr) + 41'((int'(ax.len) + 1) * AxiBeatBytes) - 41'd1;
    if (watch_overlap) return ax.addr <= watch_high && last_byte >= 41'(watch_low);
    return ax.addr >= watch_low && ax.addr <= watch_high;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_sent = 0;
      writes_answered = 0;
    end else begin
      if (watch_read && axi_req.ar_valid && axi_rsp.ar_ready && watched(axi_req.ar)) begin
        watch_hit = 1'b1;
      end
      if (!watch_read && axi_req.aw_valid && axi_rsp.aw_ready && watched(axi_req.aw)) begin
        watch_hit = 1'b1;
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) writes_sent++;
      if (axi_rsp.b_valid && axi_req.b_ready) writes_answered++;
    end
  end

  // COMMAND PARSING
  function automatic void split(input string line, ref string tokens[$]);
    string token;
    tokens.delete();
    token = "";
    for (int i = 0; i < line.len(); i++) begin
      byte ch;
      ch = line[i];
      if (ch == "#") break;
      if (ch == " " || ch == "\t" || ch == "\n" || ch == 8'h0d) begin
        if (token.len() != 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(ch)};
      end
    end
    if (token.len() != 0) tokens.push_back(token);
  endfunction

  function automatic bit is_digits(input string text, input bit hex);
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      byte ch;
      ch = text[i];
      if (!((ch >= "0" && ch <= "9") ||
            (hex && ((ch >= "a" && ch <= "f") || (ch >= "A" && ch <= "F") || ch == "_")))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Decimal, or hex with 0x
  function automatic bit to_number(input string text, output logic [63:0] value);
    string digits;
    value = '0;
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X")) begin
      digits = text.substr(2, text.len() - 1);
      if (!is_digits(digits, 1'b1)) return 1'b0;
      return $sscanf(digits, "%h", value) == 1;
    end
    if (!is_digits(text, 1'b0)) return 1'b0;
    return $sscanf(text, "%d", value) == 1;
  endfunction

  function automatic bit get_args(input string tokens[$], input int unsigned required,
                                  input int unsigned optional, ref logic [63:0] args[$]);
    logic [63:0] value;
    args.delete();
    if (tokens.size() < required + 1 || tokens.size() > required + optional + 1) return 1'b0;
    for (int i = 1; i < tokens.size(); i++) begin
      if (!to_number(tokens[i], value)) return 1'b0;
      args.push_back(value);
    end
    return 1'b1;
  endfunction

  // WAITS
  task automatic poll_status(input int unsigned bit_index, input longint unsigned limit,
                             input string where);
    logic [31:0] status;
    logic slverr;
    longint unsigned start;
    start = cycle();
    forever begin
      reg_read(RegStatus, status, slverr);
      if (slverr) fail({where, ": STATUS read refused"});
      if (!status[bit_index]) break;
      if (cycle() - start >= limit) begin
        fail($sformatf("%s: STATUS bit %0d still set after %0d cycles", where, bit_index, limit));
        break;
      end
      repeat (PollCycles) @(posedge clk);
    end
  endtask

  task automatic do_reset(input int unsigned cycles);
    logic [31:0] id_value;
    logic        slverr;

    // Hold the bus so that no access is cut in half.
    u_apb.lock();
    in_reset = 1'b1;
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    log_line($sformatf("RST %0d", cycle()));
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;

    // access in the first cycle out of reset
    u_apb.transfer(1'b0, 32'(RegId), '0, '0, ProtPrivileged, id_value, slverr);
    u_apb.unlock();
    in_reset = 1'b0;
    if (slverr || id_value !== RdpIdValue) begin
      fail($sformatf("first access after reset: ID 0x%08x slverr %0d", id_value, slverr));
    end
  endtask

  // COMMANDS
  task automatic execute(input string tokens[$], output bit done);
    logic            [63:0] args   [$];
    logic            [31:0] data;
    logic                   slverr;
    longint unsigned        start;
    string                  where;
    string                  name;

    done  = 1'b0;
    name  = tokens[0];
    where = $sformatf("line %0d (%s)", line_number, name);

    case (name)
      "seed": begin
        if (!get_args(tokens, 1, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        u_mem.set_seed(args[0]);
        u_whold.rng = args[0] ^ 64'h5851_f42d_4c95_7f2d;
      end

      "axi_latency": begin
        if (!get_args(tokens, 2, 0, args) || args[0] > args[1]) begin
          fail({where, ": bad arguments"});
          return;
        end
        u_mem.set_latency(int'(args[0]), int'(args[1]));
      end

      "axi_stall": begin
        if (!get_args(tokens, 1, 0, args) || args[0] > 100) begin
          fail({where, ": bad arguments"});
          return;
        end
        u_mem.set_stall(int'(args[0]));
      end

      "axi_error": begin
        logic [63:0] low;
        logic [63:0] high;
        if (tokens.size() != 5 || !to_number(tokens[1], low) || !to_number(tokens[2], high) ||
            !(tokens[3] inside {"rd", "wr", "rw"}) || !(tokens[4] inside {"slverr", "decerr"})) begin
          fail({where, ": bad arguments"});
          return;
        end
        u_mem.add_error(low, high, tokens[3] != "wr", tokens[3] != "rd",
                        tokens[4] == "slverr" ? AxiRespSlverr : AxiRespDecerr);
      end

      "axi_error_clear": u_mem.error_ranges.delete();

      "w_hold": begin
        if (!get_args(tokens, 3, 0, args) || args[0] > 1000 || args[1] == 0 || args[1] > args[2]) begin
          fail({where, ": bad arguments"});
          return;
        end
        u_whold.set_runs(int'(args[0]), int'(args[1]), int'(args[2]));
      end

      "mem_file": begin
        if (tokens.size() != 2) begin
          fail({where, ": bad arguments"});
          return;
        end
        begin
          int unsigned words_before;
          words_before = u_mem.mem.num();
          $readmemh(tokens[1], u_mem.mem);
          log_line($sformatf("LOADED %0d", u_mem.mem.num()));
          if (u_mem.mem.num() == words_before) fail($sformatf("%s: no words loaded from %s", where, tokens[1]));
        end
      end

      "dump": begin
        if (tokens.size() != 2) begin
          fail({where, ": bad arguments"});
          return;
        end
        $writememh(tokens[1], u_mem.mem);
      end

      "burst_log": begin
        if (!get_args(tokens, 1, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        u_mon.log_bursts = args[0][0];
      end

      "apb_write": begin
        logic expect_err;
        if (!get_args(tokens, 2, 1, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        expect_err = args.size() > 2 ? args[2][0] : 1'b0;
        reg_write(args[0][11:0], args[1][31:0], slverr);
        if (slverr !== expect_err) begin
          fail($sformatf("%s: write 0x%03x PSLVERR %0d, expected %0d", where, args[0][11:0], slverr,
                         expect_err));
        end
      end

      "apb_write_strb": begin
        logic [31:0] unused_rdata;
        if (!get_args(tokens, 4, 0, args) || args[2] > 15 || args[3] > 7) begin
          fail({where, ": bad arguments"});
          return;
        end
        u_apb.lock();
        u_apb.transfer(1'b1, 32'(args[0][11:0]), args[1][31:0], args[2][3:0], args[3][2:0],
                       unused_rdata, slverr);
        u_apb.unlock();
        if (slverr) fail($sformatf("%s: write 0x%03x refused", where, args[0][11:0]));
      end

      "apb_read": begin
        logic [31:0] mask;
        logic        expect_err;
        if (!get_args(tokens, 2, 2, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        mask = args.size() > 2 ? args[2][31:0] : 32'hffff_ffff;
        expect_err = args.size() > 3 ? args[3][0] : 1'b0;
        reg_read(args[0][11:0], data, slverr);
        if (slverr !== expect_err) begin
          fail($sformatf("%s: read 0x%03x PSLVERR %0d, expected %0d", where, args[0][11:0], slverr,
                         expect_err));
        end
        if ((data & mask) !== (args[1][31:0] & mask)) begin
          fail($sformatf("%s: read 0x%03x gave 0x%08x, expected 0x%08x mask 0x%08x", where,
                         args[0][11:0], data, args[1][31:0], mask));
        end
      end

      "apb_log": begin
        if (!get_args(tokens, 1, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        reg_read(args[0][11:0], data, slverr);
        log_line($sformatf("READ 0x%03x 0x%08x %0d", args[0][11:0], data, slverr));
      end

      "push": begin
        logic expect_err;
        logic low_err;
        if (!get_args(tokens, 1, 1, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        expect_err = args.size() > 1 ? args[1][0] : 1'b0;
        reg_write(RegDescLo, args[0][31:0], low_err);
        reg_write(RegDescHi, args[0][63:32], slverr);
        log_line($sformatf("PUSH %0d 0x%010x %0d", cycle(), args[0][39:0], slverr));
        if (low_err) fail({where, ": DESC_LO write refused"});
        if (slverr !== expect_err) begin
          fail($sformatf("%s: push of 0x%010x PSLVERR %0d, expected %0d", where, args[0][39:0], slverr,
                         expect_err));
        end
      end

      "wait": begin
        if (!get_args(tokens, 1, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        for (logic [63:0] i = 0; i < args[0]; i++) @(posedge clk);
      end

      "wait_irq": begin
        if (!get_args(tokens, 1, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        start = cycle();
        while (irq !== 1'b1 && cycle() - start < args[0]) @(posedge clk);
        if (irq !== 1'b1) fail($sformatf("%s: no interrupt within %0d cycles", where, args[0]));
      end

      "wait_compl": begin
        if (!get_args(tokens, 2, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        start = cycle();
        while (64'(completions) < args[0] && cycle() - start < args[1]) @(posedge clk);
        if (64'(completions) < args[0]) begin
          fail($sformatf("%s: %0d completions after %0d cycles, expected %0d", where, completions,
                         args[1], args[0]));
        end
      end

      "wait_idle": begin
        if (!get_args(tokens, 1, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        poll_status(StatusBusyBit, args[0], where);
      end

      "watch_burst", "watch_cover": begin
        logic [63:0] low;
        logic [63:0] high;
        if (tokens.size() != 4 || !(tokens[1] inside {"rd", "wr"}) || !to_number(tokens[2], low) ||
            !to_number(tokens[3], high)) begin
          fail({where, ": bad arguments"});
          return;
        end
        watch_read = tokens[1] == "rd";
        watch_overlap = name == "watch_cover";
        watch_low  = low[39:0];
        watch_high = high[39:0];
        watch_hit  = 1'b0;
      end

      "wait_watch": begin
        if (!get_args(tokens, 1, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        start = cycle();
        while (!watch_hit && cycle() - start < args[0]) @(posedge clk);
        if (!watch_hit) fail($sformatf("%s: no burst in range within %0d cycles", where, args[0]));
        log_line($sformatf("WATCH %0d", cycle()));
      end

      "collect": begin
        if (!get_args(tokens, 1, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        collect_on = args[0][0];
      end

      "pop_compl": pop_one();

      "drain": drain();

      "soft_reset": begin
        reg_write(RegCtrl, 32'h1, slverr);
        log_line($sformatf("SOFT_RESET %0d", cycle()));
        if (slverr) fail({where, ": CTRL write refused"});
      end

      // The write is timed from the clock edge before the last write response, so
      // that its access phase falls in the first cycle after that response.
      "soft_reset_after_b": begin
        logic [31:0] unused_rdata;
        if (!get_args(tokens, 1, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        u_apb.lock();
        start = cycle();
        forever begin
          @(posedge clk);
          #(ClockPeriod / 10);
          if (writes_sent - writes_answered == 1 && axi_rsp.b_valid && axi_req.b_ready) break;
          if (cycle() - start >= args[0]) begin
            fail($sformatf("%s: no last write response within %0d cycles", where, args[0]));
            break;
          end
        end
        u_apb.transfer(1'b1, 32'(RegCtrl), 32'h1, StrbAll, ProtPrivileged, unused_rdata, slverr);
        u_apb.unlock();
        log_line($sformatf("SOFT_RESET %0d", cycle()));
        if (slverr) fail({where, ": CTRL write refused"});
      end

      // Repeats the access back to back until the soft reset has ended: reads of
      // STATUS until bit 1 reads 0, or pushes until one is accepted. The status
      // form may push the given address right after, with no idle cycle.
      "soft_reset_end": begin
        logic        [63:0] limit;
        logic        [63:0] addr;
        logic        [31:0] refused_before;
        logic        [31:0] refused_after;
        int unsigned        refused_here;
        bit                 is_push;
        bit                 then_push;
        if (!(tokens.size() inside {3, 4}) || !(tokens[1] inside {"status", "push"}) ||
            !to_number(tokens[2], limit) || (tokens[1] == "push" && tokens.size() != 4) ||
            (tokens.size() == 4 && !to_number(tokens[3], addr))) begin
          fail({where, ": bad arguments"});
          return;
        end
        is_push = tokens[1] == "push";
        then_push = !is_push && tokens.size() == 4;
        reg_read(RegRefused, refused_before, slverr);
        if (is_push || then_push) begin
          reg_write(RegDescLo, addr[31:0], slverr);
          if (slverr) fail({where, ": DESC_LO write refused"});
        end

        u_apb.lock();
        start = cycle();
        refused_here = 0;
        forever begin
          if (is_push) begin
            u_apb.transfer(1'b1, 32'(RegDescHi), addr[63:32], StrbAll, ProtPrivileged, data, slverr);
            if (!slverr) break;
            refused_here++;
          end else begin
            u_apb.transfer(1'b0, 32'(RegStatus), '0, '0, ProtPrivileged, data, slverr);
            if (slverr) fail({where, ": STATUS read refused"});
            if (!data[StatusSoftResetBit]) begin
              if (data[StatusBusyBit] || data[StatusQueuedLsb+:4] != '0) begin
                fail($sformatf("%s: STATUS 0x%08x at the end of the soft reset, expected idle", where,
                               data));
              end
              break;
            end
          end
          if (cycle() - start >= limit) begin
            fail($sformatf("%s: soft reset still in progress after %0d cycles", where, limit));
            break;
          end
        end
        log_line($sformatf("SOFT_RESET_END %0d %s %0d", cycle(), tokens[1], refused_here));
        if (then_push) begin
          u_apb.transfer(1'b1, 32'(RegDescHi), addr[63:32], StrbAll, ProtPrivileged, data, slverr);
          if (slverr) fail($sformatf("%s: push of 0x%010x right after the soft reset refused", where,
                                     addr[39:0]));
        end
        u_apb.unlock();
        if (is_push || then_push) log_line($sformatf("PUSH %0d 0x%010x %0d", cycle(), addr[39:0], slverr));

        reg_read(RegRefused, refused_after, slverr);
        if (refused_after != refused_before + refused_here) begin
          fail($sformatf("%s: REFUSED went from %0d to %0d over %0d refused pushes", where,
                         refused_before, refused_after, refused_here));
        end
      end

      "wait_soft_reset": begin
        if (!get_args(tokens, 1, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        poll_status(StatusSoftResetBit, args[0], where);
      end

      "expect_irq": begin
        if (!get_args(tokens, 1, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        if (irq !== args[0][0]) fail($sformatf("%s: irq_o is %0b, expected %0d", where, irq, args[0]));
      end

      "rst": begin
        if (!get_args(tokens, 1, 0, args) || args[0] == 0) begin
          fail({where, ": bad arguments"});
          return;
        end
        do_reset(int'(args[0]));
      end

      "end": begin
        if (tokens.size() != 1) begin
          fail({where, ": bad arguments"});
          return;
        end
        done = 1'b1;
      end

      default: fail({where, ": unknown command"});
    endcase
  endtask

  // INTERPRETER
  initial begin
    int    cmd_fd;
    string line;
    string tokens[$];
    bit    done;
    string log_path;

    // The reset falls after time 0, because a random initial rst_n of 0 would
    // give the asynchronous resets no edge before the first clock.
    rst_n = 1'b1;
    failures = 0;
    reported = 0;
    in_reset = 1'b0;
    line_number = 0;
    collect_on = 1'b1;
    completions = 0;
    watch_hit = 1'b0;
    watch_read = 1'b1;
    watch_overlap = 1'b0;
    writes_sent = 0;
    writes_answered = 0;
    watch_low = '1;
    watch_high = '0;

    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = DefaultMaxCycles;
    if (!$value$plusargs("LOG=%s", log_path)) log_path = "ovf_rdp_tb.log";
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "FAIL cannot write log %s", log_path);
    u_mon.log_fd = log_fd;
    if (!$value$plusargs("CMD=%s", cmd_path)) begin
      fail("no +CMD=<file> given");
      finish_run();
    end
    cmd_fd = $fopen(cmd_path, "r");
    if (cmd_fd == 0) begin
      fail($sformatf("cannot open %s", cmd_path));
      finish_run();
    end

    // power-on reset
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    repeat (PowerOnCycles) @(posedge clk);
    rst_n <= 1'b1;

    done = 1'b0;
    while (!done && $fgets(line, cmd_fd) != 0) begin
      line_number++;
      split(line, tokens);
      if (tokens.size() != 0) execute(tokens, done);
    end
    $fclose(cmd_fd);
    if (!done) fail($sformatf("%s ends without 'end'", cmd_path));

    // let the checkers see the last cycles
    repeat (2) @(posedge clk);
    finish_run();
  end

endmodule
