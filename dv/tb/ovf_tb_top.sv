// Command-driven top-level testbench of Overfall-EKF.
module ovf_tb_top
  import ovf_pkg::*, ovf_bus_pkg::*;
#(
    parameter int unsigned Clients    = OvfDefaultCfg.Clients,
    parameter int unsigned Tracks     = OvfDefaultCfg.Tracks,
    parameter int unsigned Detections = OvfDefaultCfg.Detections
);

  localparam ovf_cfg_t Cfg = '{
      Clients: Clients,
      Tracks: Tracks,
      Detections: Detections,
      Lanes: OvfDefaultCfg.Lanes,
      DescQueueDepth: OvfDefaultCfg.DescQueueDepth,
      ComplQueueDepth: OvfDefaultCfg.ComplQueueDepth,
      AxiAddrWidth: OvfDefaultCfg.AxiAddrWidth,
      AxiIdWidth: OvfDefaultCfg.AxiIdWidth
  };

  localparam realtime ClockPeriod = 12.5ns;
  localparam int unsigned PowerOnCycles = 8;
  localparam int unsigned RetryCycles = 16;
  localparam int unsigned MaxErrors = 20;
  localparam logic [2:0] ProtPrivileged = 3'b001;
  localparam logic [3:0] StrbAll = 4'hf;
  localparam longint unsigned DefaultMaxCycles = 2_000_000;

  // Register fields used by the bench itself
  localparam int unsigned CtrlSoftResetBit = 1;
  localparam int unsigned StatusHeldLsb = 8;  // completions held, 3 bits
  localparam logic [31:0] IrqCompletion = 32'h1;

  // CLOCK, RESET AND DUT
  logic                          clk;
  logic                          rst_n;
  logic            [Clients-1:0] irq;
  ovf_apb_req_t                  apb_req;
  ovf_apb_rsp_t                  apb_rsp;
  ovf_axi_req_t                  axi_req;
  ovf_axi_rsp_t                  axi_rsp;
  longint unsigned               cycle;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  ovf_top #(
      .Cfg      (Cfg),
      .apb_req_t(ovf_apb_req_t),
      .apb_rsp_t(ovf_apb_rsp_t),
      .axi_req_t(ovf_axi_req_t),
      .axi_rsp_t(ovf_axi_rsp_t)
  ) u_dut (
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

  ovf_tb_axi_mem #(
      .axi_req_t(ovf_axi_req_t),
      .axi_rsp_t(ovf_axi_rsp_t)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  ovf_tb_check #(
      .Cfg      (Cfg),
      .apb_req_t(ovf_apb_req_t),
      .apb_rsp_t(ovf_apb_rsp_t),
      .axi_req_t(ovf_axi_req_t),
      .axi_rsp_t(ovf_axi_rsp_t)
  ) u_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_i(apb_rsp),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp),
      .irq_i    (irq)
  );

  ovf_tb_cover #(
      .Cfg(Cfg)
  ) u_cover (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_i(apb_rsp),
      .axi_req_i(axi_req),
      .axi_rsp_i(axi_rsp)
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

  function automatic void log_line(string text);
    if (log_fd != 0) $fdisplay(log_fd, "%s", text);
  endfunction

  function automatic void fail(string reason);
    failures++;
    log_line($sformatf("FAIL %s", reason));
    $display("[%0t] cycle %0d FAIL %s", $time, cycle, reason);
  endfunction

  function automatic int checker_errors();
    return u_check.errors + u_apb.errors + u_mem.errors;
  endfunction

  function automatic string checker_message();
    if (u_check.errors != 0) return u_check.last_error;
    if (u_mem.errors != 0) return u_mem.last_error;
    return u_apb.last_error;
  endfunction

  task automatic finish_run();
    if (checker_errors() != 0 && reported == 0) fail($sformatf("checker: %s", checker_message()));
    if (failures == 0) begin
      log_line("PASS");
      $display("PASS %s (%0d cycles)", cmd_path, cycle);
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
    if (cycle >= max_cycles) begin
      fail($sformatf("watchdog at cycle %0d (line %0d)", cycle, line_number));
      $fclose(log_fd);
      $fatal(1, "FAIL %s (watchdog)", cmd_path);
    end
  end

  // REGISTER ACCESS
  function automatic logic [31:0] client_reg(input int unsigned client, input logic [11:0] offset);
    return 32'(ClientPageBase) * (client + 1) + 32'(offset);
  endfunction

  function automatic logic [31:0] global_reg(input logic [11:0] offset);
    return 32'(offset);
  endfunction

  task automatic reg_write(input logic [31:0] addr, input logic [31:0] data, output logic slverr);
    u_apb.write(addr, data, StrbAll, ProtPrivileged, slverr);
  endtask

  task automatic reg_read(input logic [31:0] addr, output logic [31:0] data, output logic slverr);
    u_apb.read(addr, ProtPrivileged, data, slverr);
  endtask

  // CLIENT STATE
  bit                 collect_on    [MaxClients];
  int unsigned        completions   [MaxClients];
  logic        [31:0] ctrl_written  [MaxClients];
  bit                 in_reset;
  int unsigned        sample_period;
  int unsigned        sample_epoch;

  // Keep the last CTRL value written to each client page, by anyone.
  always @(posedge clk) begin
    if (rst_n && apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite &&
        !apb_rsp.pslverr && apb_req.paddr[11:0] == RegCtrl) begin
      for (int c = 0; c < MaxClients; c++) begin
        if (int'(apb_req.paddr[ApbDecodeWidth-1:12]) == c + 1) ctrl_written[c] = apb_req.pwdata;
      end
    end
  end

  // COMPLETION COLLECTORS
  task automatic drain_client(input int unsigned client);
    /* verilator lint_off UNUSEDSIGNAL */  // only the held count of STATUS is used
    logic  [31:0] status;
    /* verilator lint_on UNUSEDSIGNAL */
    logic  [31:0] words  [ComplWords];
    logic         slverr;
    string        text;

    reg_write(client_reg(client, RegIrqStatus), IrqCompletion, slverr);
    if (slverr) fail($sformatf("collector: IRQ_STATUS write of client %0d refused", client));
    forever begin
      reg_read(client_reg(client, RegStatus), status, slverr);
      if (slverr) fail($sformatf("collector: STATUS read of client %0d refused", client));
      if (status[StatusHeldLsb+:3] == '0 || in_reset) break;
      for (int w = 0; w < ComplWords; w++) begin
        reg_read(client_reg(client, RegComplBase + 12'(4 * w)), words[w], slverr);
        if (slverr) fail($sformatf("collector: completion read of client %0d refused", client));
      end
      reg_write(client_reg(client, RegComplPop), 32'h1, slverr);
      if (slverr) fail($sformatf("collector: pop of client %0d refused", client));
      text = $sformatf("COMPL %0d %0d", client, cycle);
      foreach (words[w]) text = {text, $sformatf(" 0x%08x", words[w])};
      log_line(text);
      completions[client]++;
    end
  endtask

  for (genvar c = 0; c < Clients; c++) begin : gen_collector
    initial begin
      wait (rst_n === 1'b1);
      forever begin
        @(posedge clk);
        if (collect_on[c] && !in_reset && rst_n && irq[c]) drain_client(c);
      end
    end
  end

  // ENGINE CYCLE SAMPLER
  // Samples start on a fixed grid of cycles, so the time the reads take does
  // not stretch the period.
  task automatic sampler(input int unsigned epoch);
    logic            [31:0] value;
    logic                   slverr;
    string                  text;
    longint unsigned        start;
    longint unsigned        next;
    next = cycle + 64'(sample_period);
    while (sample_epoch == epoch) begin
      while (cycle < next) @(posedge clk);
      next += 64'(sample_period);
      if (sample_epoch != epoch) break;
      if (in_reset) continue;
      start = cycle;
      text  = "";
      for (int c = 0; c < MaxClients; c++) begin
        value = '0;
        if (c < Clients) begin
          reg_read(client_reg(c, RegEngineCycles), value, slverr);
          if (slverr) fail($sformatf("sampler: ENGINE_CYCLES of client %0d refused", c));
        end
        text = {text, $sformatf(" %0d", value)};
      end
      log_line($sformatf("CYC %0d%s", start, text));
    end
  endtask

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

  // Decimal, or hex with 0x. Hex-only fields (mem_file) pass force_hex.
  function automatic bit to_number(input string text, output logic [63:0] value,
                                   input bit force_hex = 1'b0);
    string digits;
    value = '0;
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X")) begin
      digits = text.substr(2, text.len() - 1);
      if (!is_digits(digits, 1'b1)) return 1'b0;
      return $sscanf(digits, "%h", value) == 1;
    end
    if (force_hex) begin
      if (!is_digits(text, 1'b1)) return 1'b0;
      return $sscanf(text, "%h", value) == 1;
    end
    if (!is_digits(text, 1'b0)) return 1'b0;
    return $sscanf(text, "%d", value) == 1;
  endfunction

  // Arguments after the command word, with an optional tail.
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

  // COMMANDS
  task automatic do_push(input int unsigned client, input logic [63:0] addr, output logic slverr,
                         output longint unsigned when);
    logic low_err;
    reg_write(client_reg(client, RegDescLo), addr[31:0], low_err);
    reg_write(client_reg(client, RegDescHi), addr[63:32], slverr);
    when = cycle;
    if (low_err && !slverr) fail($sformatf("push %0d: DESC_LO refused but DESC_HI taken", client));
  endtask

  task automatic do_reset(input int unsigned cycles);
    logic [31:0] id_value;
    logic        slverr;

    // Hold the bus so that no access is cut in half.
    u_apb.lock();
    in_reset = 1'b1;
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    log_line($sformatf("RST %0d", cycle));
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;

    // access in the first cycle out of reset
    u_apb.transfer(1'b0, global_reg(RegId), '0, '0, ProtPrivileged, id_value, slverr);
    u_apb.unlock();
    in_reset = 1'b0;
    if (slverr || id_value !== OvfIdValue) begin
      fail($sformatf("first access after reset: ID 0x%08x slverr %0d", id_value, slverr));
    end
  endtask

  task automatic load_mem_file(input string path);
    int    fd;
    string line;
    string tokens[$];
    logic [63:0] addr;
    logic [63:0] data;
    int    count;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("line %0d: cannot open %s", line_number, path));
      return;
    end
    count = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      split(line, tokens);
      if (tokens.size() == 0) continue;
      if (tokens.size() != 2 || !to_number(
              tokens[0], addr, 1'b1
          ) || !to_number(
              tokens[1], data, 1'b1
          ) || addr[2:0] != '0) begin
        fail($sformatf("%s: bad line '%s'", path, line));
        break;
      end
      u_mem.write_word(addr, data);
      count++;
    end
    $fclose(fd);
    if (count == 0) fail($sformatf("%s holds no words", path));
  endtask

  task automatic execute(input string tokens[$], output bit done);
    logic            [63:0] args   [$];
    logic            [63:0] args_value;
    logic            [31:0] data;
    logic                   slverr;
    longint unsigned        when;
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
        bit          on_read;
        bit          on_write;
        logic [63:0] low;
        logic [63:0] high;
        logic [ 1:0] resp;
        if (tokens.size() != 5 || !to_number(
                tokens[1], low
            ) || !to_number(
                tokens[2], high
            ) || !(tokens[3] inside {"rd", "wr", "rw"}) ||
                !(tokens[4] inside {"slverr", "decerr"})) begin
          fail({where, ": bad arguments"});
          return;
        end
        on_read = tokens[3] != "wr";
        on_write = tokens[3] != "rd";
        resp = tokens[4] == "slverr" ? AxiRespSlverr : AxiRespDecerr;
        u_mem.add_error(low, high, on_read, on_write, resp);
      end

      // axi_hold r|b CYCLES [ID]: RVALID or BVALID low from the next cycle on,
      // for every ID or for one
      "axi_hold": begin
        logic [63:0] id;
        if (!(tokens.size() inside {3, 4}) || !(tokens[1] inside {"r", "b"}) || !to_number(
                tokens[2], args_value
            ) || (tokens.size() == 4 && !(to_number(
                tokens[3], id
            ) && id < 64'(u_mem.NumIds)))) begin
          fail({where, ": bad arguments"});
          return;
        end
        if (tokens.size() == 3) begin
          u_mem.hold(tokens[1] == "b", args_value);
          log_line($sformatf("HOLD %s %0d %0d", tokens[1], cycle, args_value));
        end else begin
          u_mem.hold_id(tokens[1] == "b", int'(id), args_value);
          log_line($sformatf("HOLD %s %0d %0d %0d", tokens[1], cycle, args_value, id));
        end
      end

      // watch INDEX ar|aw LOW HIGH: stamp the address handshakes in a range
      "watch": begin
        logic [63:0] low;
        logic [63:0] high;
        if (tokens.size() != 5 || !to_number(
                tokens[1], args_value
            ) || args_value >= 64'(u_check.Watches) || !(tokens[2] inside {"ar", "aw"}) ||
                !to_number(
                tokens[3], low
            ) || !to_number(
                tokens[4], high
            ) || low > high) begin
          fail({where, ": bad arguments"});
          return;
        end
        u_check.watch(int'(args_value), tokens[2] == "aw", low, high);
      end

      // wait_watch INDEX COUNT DELAY LIMIT: until DELAY cycles after the
      // COUNT-th handshake of a watch
      "wait_watch": begin
        longint unsigned hit;
        if (!get_args(tokens, 4, 0, args) || args[0] >= 64'(u_check.Watches) || args[1] == 0) begin
          fail({where, ": bad arguments"});
          return;
        end
        when = cycle;
        while (64'(u_check.watch_count(int'(args[0]))) < args[1] && cycle - when < args[3]) begin
          @(posedge clk);
        end
        if (64'(u_check.watch_count(int'(args[0]))) < args[1]) begin
          fail($sformatf("%s: watch %0d has %0d handshakes after %0d cycles, expected %0d", where,
                         args[0], u_check.watch_count(int'(args[0])), args[3], args[1]));
          return;
        end
        hit = u_check.watch_hit(int'(args[0]), int'(args[1]) - 1);
        while (u_check.now < hit + args[2]) @(posedge clk);
        log_line($sformatf("WATCH %0d %0d %0d %0d", args[0], args[1], cycle - (u_check.now - hit),
                           cycle));
      end

      // watch_log INDEX: every handshake of a watch, in cycles of the log
      "watch_log": begin
        string text;
        if (!get_args(tokens, 1, 0, args) || args[0] >= 64'(u_check.Watches)) begin
          fail({where, ": bad arguments"});
          return;
        end
        text = $sformatf("HITS %0d", args[0]);
        for (int i = 0; i < int'(u_check.watch_count(int'(args[0]))); i++) begin
          text = {text, $sformatf(" %0d", cycle - (u_check.now - u_check.watch_hit(int'(args[0]), i)))};
        end
        log_line(text);
      end

      // forbid ar|aw LOW HIGH GRACE: no request may start in a range from
      // GRACE cycles on
      "forbid": begin
        logic [63:0] low;
        logic [63:0] high;
        if (tokens.size() != 5 || !(tokens[1] inside {"ar", "aw"}) || !to_number(
                tokens[2], low
            ) || !to_number(
                tokens[3], high
            ) || !to_number(
                tokens[4], args_value
            ) || low > high) begin
          fail({where, ": bad arguments"});
          return;
        end
        u_check.forbid(tokens[1] == "aw", low, high, args_value);
        log_line($sformatf("FORBID %s 0x%0h 0x%0h %0d", tokens[1], low, high,
                           cycle + args_value));
      end

      // wait_still CLIENT SPAN LIMIT: until a span in which the client's
      // ENGINE_CYCLES stays the same and no AXI channel hands over
      "wait_still": begin
        logic            [31:0] first_reading;
        logic            [31:0] last_reading;
        longint unsigned        start;
        bit                     still;
        if (!get_args(tokens, 3, 0, args) || args[0] >= 64'(Clients) || args[1] == 0) begin
          fail({where, ": bad arguments"});
          return;
        end
        when  = cycle;
        still = 1'b0;
        while (!still && cycle - when < args[2]) begin
          start = u_check.now;
          reg_read(client_reg(int'(args[0]), RegEngineCycles), first_reading, slverr);
          for (logic [63:0] i = 0; i < args[1]; i++) @(posedge clk);
          reg_read(client_reg(int'(args[0]), RegEngineCycles), last_reading, slverr);
          if (slverr) fail($sformatf("%s: ENGINE_CYCLES of client %0d refused", where, args[0]));
          still = first_reading == last_reading && u_check.last_busy < start;
        end
        if (!still) begin
          fail($sformatf("%s: client %0d not still for %0d cycles within %0d", where, args[0],
                         args[1], args[2]));
          return;
        end
        log_line($sformatf("STILL %0d %0d %0d", args[0], cycle, last_reading));
      end

      // wait_turn CLIENT OTHER SPAN LIMIT: until the client's ENGINE_CYCLES
      // has risen and then stayed the same over SPAN cycles in which the
      // other client's rose, that is until the other client's turn follows
      // one of the client's own
      "wait_turn": begin
        logic [31:0] own_before;
        logic [31:0] own_after;
        logic [31:0] other_before;
        logic [31:0] other_after;
        bit          rose;
        bit          found;
        if (!get_args(
                tokens, 4, 0, args
            ) || args[0] >= 64'(Clients) || args[1] >= 64'(Clients) || args[0] == args[1] ||
                args[2] == 0) begin
          fail({where, ": bad arguments"});
          return;
        end
        when  = cycle;
        rose  = 1'b0;
        found = 1'b0;
        reg_read(client_reg(int'(args[0]), RegEngineCycles), own_before, slverr);
        reg_read(client_reg(int'(args[1]), RegEngineCycles), other_before, slverr);
        while (!found && cycle - when < args[3]) begin
          for (logic [63:0] i = 0; i < args[2]; i++) @(posedge clk);
          reg_read(client_reg(int'(args[0]), RegEngineCycles), own_after, slverr);
          reg_read(client_reg(int'(args[1]), RegEngineCycles), other_after, slverr);
          if (slverr) fail($sformatf("%s: ENGINE_CYCLES refused", where));
          found = rose && own_after == own_before && other_after != other_before;
          rose = rose || own_after != own_before;
          own_before = own_after;
          other_before = other_after;
        end
        if (!found) begin
          fail($sformatf("%s: no turn of client %0d followed one of client %0d within %0d cycles",
                         where, args[1], args[0], args[3]));
          return;
        end
        log_line($sformatf("TURN %0d %0d %0d %0d", args[0], cycle, own_after, other_after));
      end

      "mem": begin
        if (!get_args(tokens, 2, 0, args) || args[0][2:0] != '0) begin
          fail({where, ": bad arguments"});
          return;
        end
        u_mem.write_word(args[0], args[1]);
      end

      "mem_file": begin
        if (tokens.size() != 2) begin
          fail({where, ": bad arguments"});
          return;
        end
        load_mem_file(tokens[1]);
      end

      "apb_write": begin
        logic [2:0] prot;
        logic       expect_err;
        if (!get_args(
                tokens, 2, 2, args
            ) || (args.size() > 2 && args[2] > 1) || (args.size() > 3 && args[3] > 7)) begin
          fail({where, ": bad arguments"});
          return;
        end
        expect_err = args.size() > 2 ? args[2][0] : 1'b0;
        prot = args.size() > 3 ? args[3][2:0] : ProtPrivileged;
        u_apb.write(args[0][31:0], args[1][31:0], StrbAll, prot, slverr);
        if (slverr !== expect_err) begin
          fail(
              $sformatf(
              "%s: write 0x%08x PSLVERR %0d, expected %0d", where, args[0][31:0], slverr, expect_err
              ));
        end
      end

      "apb_read": begin
        logic [31:0] mask;
        logic        expect_err;
        if (!get_args(tokens, 2, 2, args) || (args.size() > 3 && args[3] > 1)) begin
          fail({where, ": bad arguments"});
          return;
        end
        mask = args.size() > 2 ? args[2][31:0] : 32'hffff_ffff;
        expect_err = args.size() > 3 ? args[3][0] : 1'b0;
        reg_read(args[0][31:0], data, slverr);
        if (slverr !== expect_err) begin
          fail($sformatf(
               "%s: read 0x%08x PSLVERR %0d, expected %0d", where, args[0][31:0], slverr, expect_err
               ));
        end
        if ((data & mask) !== (args[1][31:0] & mask)) begin
          fail($sformatf(
               "%s: read 0x%08x gave 0x%08x, expected 0x%08x mask 0x%08x",
               where,
               args[0][31:0],
               data,
               args[1][31:0],
               mask
               ));
        end
      end

      "apb_log": begin
        if (!get_args(tokens, 1, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        reg_read(args[0][31:0], data, slverr);
        log_line($sformatf("READ 0x%08x 0x%08x", args[0][31:0], data));
      end

      "push": begin
        logic expect_err;
        if (!get_args(
                tokens, 2, 1, args
            ) || args[0] >= 64'(MaxClients) || (args.size() > 2 && args[2] > 1)) begin
          fail({where, ": bad arguments"});
          return;
        end
        expect_err = args.size() > 2 ? args[2][0] : 1'b0;
        do_push(int'(args[0]), args[1], slverr, when);
        log_line($sformatf("PUSH %0d %0d %0d", args[0], when, slverr));
        if (slverr !== expect_err) begin
          fail(
              $sformatf(
              "%s: push to client %0d PSLVERR %0d, expected %0d", where, args[0], slverr, expect_err
              ));
        end
      end

      "push_retry": begin
        if (!get_args(tokens, 2, 0, args) || args[0] >= 64'(Clients)) begin
          fail({where, ": bad arguments"});
          return;
        end
        forever begin
          do_push(int'(args[0]), args[1], slverr, when);
          if (!slverr) break;
          repeat (RetryCycles) @(posedge clk);
        end
        log_line($sformatf("PUSH %0d %0d 0", args[0], when));
      end

      "wait": begin
        if (!get_args(tokens, 1, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        for (logic [63:0] i = 0; i < args[0]; i++) @(posedge clk);
      end

      "wait_compl": begin
        longint unsigned limit;
        if (!get_args(tokens, 2, 1, args) || args[0] >= 64'(Clients)) begin
          fail({where, ": bad arguments"});
          return;
        end
        limit = args.size() > 2 ? args[2] : max_cycles;
        when  = cycle;
        while (64'(completions[int'(args[0])]) < args[1] && cycle - when < limit) @(posedge clk);
        if (64'(completions[int'(args[0])]) < args[1]) begin
          fail($sformatf(
               "%s: client %0d has %0d completions after %0d cycles, expected %0d",
               where,
               args[0],
               completions[int'(args[0])],
               limit,
               args[1]
               ));
        end
      end

      "collect": begin
        if (!get_args(tokens, 2, 0, args) || args[0] >= 64'(Clients) || args[1] > 1) begin
          fail({where, ": bad arguments"});
          return;
        end
        collect_on[int'(args[0])] = args[1][0];
      end

      "soft_reset": begin
        if (!get_args(tokens, 1, 0, args) || args[0] >= 64'(Clients)) begin
          fail({where, ": bad arguments"});
          return;
        end
        data = ctrl_written[int'(args[0])];
        data[CtrlSoftResetBit] = 1'b1;
        reg_write(client_reg(int'(args[0]), RegCtrl), data, slverr);
        log_line($sformatf("SOFT_RESET %0d %0d", args[0], cycle));
        if (slverr) fail($sformatf("%s: CTRL write refused", where));
      end

      "rst": begin
        if (!get_args(tokens, 1, 0, args) || args[0] == 0) begin
          fail({where, ": bad arguments"});
          return;
        end
        do_reset(int'(args[0]));
      end

      "dump": begin
        if (!get_args(tokens, 2, 0, args) || args[0][2:0] != '0) begin
          fail({where, ": bad arguments"});
          return;
        end
        for (longint unsigned offset = 0; offset < args[1]; offset += 64'(AxiBeatBytes)) begin
          log_line($sformatf(
                   "MEM 0x%010x 0x%016x", args[0] + offset, u_mem.read_word(args[0] + offset)));
        end
      end

      "log_counters": begin
        logic [31:0] engine_cycles;
        logic [31:0] frames;
        logic [31:0] refused;
        if (tokens.size() != 1) begin
          fail({where, ": bad arguments"});
          return;
        end
        for (int c = 0; c < Clients; c++) begin
          reg_read(client_reg(c, RegEngineCycles), engine_cycles, slverr);
          reg_read(client_reg(c, RegFrames), frames, slverr);
          reg_read(client_reg(c, RegRefused), refused, slverr);
          log_line($sformatf("COUNTERS %0d %0d %0d %0d", c, engine_cycles, frames, refused));
        end
      end

      "sample_cycles": begin
        if (!get_args(tokens, 1, 0, args)) begin
          fail({where, ": bad arguments"});
          return;
        end
        sample_epoch++;
        sample_period = int'(args[0]);
        if (sample_period != 0) begin
          fork
            automatic int unsigned epoch = sample_epoch;
            sampler(epoch);
          join_none
        end
      end

      "expect_irq": begin
        if (!get_args(tokens, 2, 0, args) || args[0] >= 64'(Clients) || args[1] > 1) begin
          fail({where, ": bad arguments"});
          return;
        end
        if (irq[int'(args[0])] !== args[1][0]) begin
          fail($sformatf(
               "%s: irq_o[%0d] is %0b, expected %0d", where, args[0], irq[int'(args[0])], args[1]));
        end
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
    cycle = 0;
    failures = 0;
    reported = 0;
    in_reset = 1'b0;
    sample_period = 0;
    sample_epoch = 0;
    line_number = 0;
    foreach (collect_on[c]) begin
      collect_on[c]   = 1'b1;
      completions[c]  = 0;
      ctrl_written[c] = '0;
    end

    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = DefaultMaxCycles;
    if (!$value$plusargs("LOG=%s", log_path)) log_path = "ovf_tb.log";
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "FAIL cannot write log %s", log_path);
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
    while (!done && $fgets(
        line, cmd_fd
    ) != 0) begin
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
