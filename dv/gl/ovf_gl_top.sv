// Command-driven harness of the smallest build for Icarus, on RTL or a netlist.
`timescale 1ns / 1ps
module ovf_gl_top;

  localparam realtime ClockPeriod = 12.5ns;
  localparam realtime SampleLead = 1ns;
  localparam int unsigned PowerOnCycles = 8;
  localparam int unsigned RetryCycles = 16;
  localparam int unsigned MaxTokens = 6;
  localparam longint unsigned DefaultMaxCycles = 400_000;
  localparam logic [2:0] ProtPrivileged = 3'b001;
  localparam logic [3:0] StrbAll = 4'hf;

  // Register map of the client page. The Verilator build checks these
  // against ovf_pkg, which Icarus cannot read.
  localparam logic [31:0] ClientPage = 32'h1000;  // client 0
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegDescLo = 12'h008;
  localparam logic [11:0] RegDescHi = 12'h00c;
  localparam logic [11:0] RegComplBase = 12'h010;
  localparam logic [11:0] RegComplPop = 12'h028;
  localparam logic [11:0] RegIrqStatus = 12'h02c;
  localparam int unsigned ComplWords = 6;
  localparam int unsigned StatusHeldLsb = 8;
  localparam logic [31:0] OvfIdValue = 32'h4f56_4601;

  `include "ovf_gl_types.svh"

`ifdef VERILATOR
  initial begin
    if ($bits(apb_req_t) != $bits(ovf_bus_pkg::ovf_apb_req_t) ||
        $bits(apb_rsp_t) != $bits(ovf_bus_pkg::ovf_apb_rsp_t) ||
        $bits(axi_req_t) != $bits(ovf_bus_pkg::ovf_axi_req_t) ||
        $bits(axi_rsp_t) != $bits(ovf_bus_pkg::ovf_axi_rsp_t) ||
        ClientPage != 32'(ovf_pkg::ClientPageBase) || RegStatus != ovf_pkg::RegStatus ||
        RegDescLo != ovf_pkg::RegDescLo || RegDescHi != ovf_pkg::RegDescHi ||
        RegComplBase != ovf_pkg::RegComplBase || RegComplPop != ovf_pkg::RegComplPop ||
        RegIrqStatus != ovf_pkg::RegIrqStatus || ComplWords != ovf_pkg::ComplWords ||
        OvfIdValue != ovf_pkg::OvfIdValue) begin
      $fatal(1, "FAIL harness types or registers differ from ovf_pkg");
    end
  end
`endif

  // CLOCK, RESET AND DUT
  logic            clk;
  logic            rst_n;
  apb_req_t        apb_req;
  apb_rsp_t        apb_rsp;
  axi_req_t        axi_req;
  axi_rsp_t        axi_rsp;
  logic     [0:0]  irq;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  ovf_build_min u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .irq_o    (irq)
  );

  // Outputs are sampled just before the rising edge, because a netlist
  // updates them on the edge itself.
  apb_rsp_t apb_rsp_s;
  axi_req_t axi_req_s;
  logic     irq_s;

  always @(negedge clk) begin
    #(ClockPeriod / 2 - SampleLead);
    apb_rsp_s = apb_rsp;
    axi_req_s = axi_req;
    irq_s     = irq[0];
  end

  ovf_tb_apb #(
      .req_t(apb_req_t),
      .rsp_t(apb_rsp_t)
  ) u_apb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp_s)
  );

  ovf_gl_mem #(
      .req_t(axi_req_t),
      .rsp_t(axi_rsp_t)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req_s),
      .rsp_o (axi_rsp)
  );

  // LOG AND FAILURES
  int              log_fd;
  int              failures;
  longint unsigned max_cycles;
  int              line_number;
  string           cmd_path;
  int unsigned     completions;

  function automatic void log_line(input string text);
    if (log_fd != 0) $fdisplay(log_fd, "%s", text);
  endfunction

  function automatic void fail(input string reason);
    failures++;
    log_line($sformatf("FAIL %s", reason));
    $display("[%0t] cycle %0d FAIL %s", $time, cycle, reason);
  endfunction

  task automatic finish_run();
    if (u_mem.errors != 0) fail($sformatf("AXI memory: %0d errors, last: %s", u_mem.errors,
                                          u_mem.last_error));
    if (failures == 0) begin
      log_line("PASS");
      $display("PASS %s (%0d cycles)", cmd_path, cycle);
    end else begin
      log_line("FAIL end");
      $display("FAIL %s (%0d failures)", cmd_path, failures);
    end
    $fclose(log_fd);
    $finish;
  endtask

  // watchdog
  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      fail($sformatf("watchdog at cycle %0d (line %0d)", cycle, line_number));
      finish_run();
    end
  end

  // APB
  // An access error of the requester fails the run as soon as its transfer
  // ends. Transfers take turns, so each error is seen once.
  int apb_reported;

  function automatic void check_apb();
    if (u_apb.errors != apb_reported) begin
      apb_reported = u_apb.errors;
      fail($sformatf("APB: %s", u_apb.last_error));
    end
  endfunction

  task automatic reg_write(input logic [31:0] addr, input logic [31:0] data, input logic [2:0] prot,
                           output logic slverr);
    u_apb.write(addr, data, StrbAll, prot, slverr);
    check_apb();
  endtask

  task automatic reg_read(input logic [31:0] addr, output logic [31:0] data,
                          output logic slverr);
    u_apb.read(addr, ProtPrivileged, data, slverr);
    check_apb();
  endtask

  // COMPLETION COLLECTOR
  task automatic drain();
    logic  [31:0] status;
    logic  [31:0] word;
    logic         slverr;
    string        text;
    reg_write(ClientPage + RegIrqStatus, 32'h1, ProtPrivileged, slverr);
    forever begin
      reg_read(ClientPage + RegStatus, status, slverr);
      if (slverr || $isunknown(status[StatusHeldLsb+:3]) || status[StatusHeldLsb+:3] == '0) break;
      text = $sformatf("COMPL 0 %0d", cycle);
      for (int w = 0; w < ComplWords; w++) begin
        reg_read(ClientPage + RegComplBase + 4 * w, word, slverr);
        text = {text, $sformatf(" 0x%08x", word)};
      end
      reg_write(ClientPage + RegComplPop, 32'h1, ProtPrivileged, slverr);
      log_line(text);
      completions++;
    end
  endtask

  initial begin
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    forever begin
      @(posedge clk);
      if (irq_s === 1'b1) drain();
    end
  end

  // COMMAND PARSING
  function automatic bit is_space(input byte character);
    return character == " " || character == "\t" || character == "\n" || character == 8'h0d;
  endfunction

  function automatic bit is_digits(input string text, input bit hex);
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      if (!((text[i] >= "0" && text[i] <= "9") ||
            (hex && ((text[i] >= "a" && text[i] <= "f") || (text[i] >= "A" && text[i] <= "F")))))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Decimal, or hex with 0x. Fields of a memory file are hex.
  task automatic to_number(input string text, input bit hex, output logic [63:0] value,
                           output bit ok);
    string digits;
    value = '0;
    ok = 1'b0;
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X")) begin
      digits = text.substr(2, text.len() - 1);
      ok = is_digits(digits, 1'b1) && $sscanf(digits, "%h", value) == 1;
    end else if (hex) begin
      ok = is_digits(text, 1'b1) && $sscanf(text, "%h", value) == 1;
    end else begin
      ok = is_digits(text, 1'b0) && $sscanf(text, "%d", value) == 1;
    end
  endtask

  task automatic load_mem_file(input string path);
    int          fd;
    int          count;
    string       line;
    string       first;
    string       second;
    logic [63:0] addr;
    logic [63:0] data;
    bit          addr_ok;
    bit          data_ok;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    count = 0;
    while ($fgets(line, fd) != 0) begin
      addr_ok = 1'b0;
      data_ok = 1'b0;
      if ($sscanf(line, "%s %s", first, second) == 2) begin
        to_number(first, 1'b1, addr, addr_ok);
        to_number(second, 1'b1, data, data_ok);
      end
      if (!addr_ok || !data_ok) begin
        fail($sformatf("%s: bad line %s", path, line));
        break;
      end
      u_mem.write_word(addr, data);
      count++;
    end
    $fclose(fd);
    if (count == 0) fail($sformatf("%s holds no words", path));
  endtask

  // COMMANDS
  // Only the commands of the gate-level scenes. Any other fails the run.
  logic [63:0] args[MaxTokens];

  task automatic execute(input string name, input int count, input string path, output bit done);
    logic [31:0] data;
    logic [31:0] mask;
    logic        slverr;
    logic        expect_err;
    string       where;

    done  = 1'b0;
    where = $sformatf("line %0d (%s)", line_number, name);
    if (name == "seed") begin
      if (count != 1) fail({where, ": bad arguments"});
      else u_mem.set_seed(args[0]);
    end else if (name == "axi_latency") begin
      if (count != 2 || args[0] > args[1]) fail({where, ": bad arguments"});
      else u_mem.set_latency(int'(args[0]), int'(args[1]));
    end else if (name == "axi_stall") begin
      if (count != 1 || args[0] > 100) fail({where, ": bad arguments"});
      else u_mem.set_stall(int'(args[0]));
    end else if (name == "mem_file") begin
      if (count != 1) fail({where, ": bad arguments"});
      else load_mem_file(path);
    end else if (name == "apb_write") begin
      if (count < 2 || count > 4 || (count > 2 && args[2] > 1) || (count > 3 && args[3] > 7)) begin
        fail({where, ": bad arguments"});
      end else begin
        expect_err = count > 2 ? args[2][0] : 1'b0;
        reg_write(args[0][31:0], args[1][31:0], count > 3 ? args[3][2:0] : ProtPrivileged,
                  slverr);
        if (slverr !== expect_err) begin
          fail($sformatf("%s: write 0x%08x PSLVERR %b, expected %0d", where, args[0][31:0],
                         slverr, expect_err));
        end
      end
    end else if (name == "apb_read") begin
      if (count < 2 || count > 4 || (count > 3 && args[3] > 1)) begin
        fail({where, ": bad arguments"});
      end else begin
        mask = count > 2 ? args[2][31:0] : 32'hffff_ffff;
        expect_err = count > 3 ? args[3][0] : 1'b0;
        reg_read(args[0][31:0], data, slverr);
        if (slverr !== expect_err || (data & mask) !== (args[1][31:0] & mask)) begin
          fail($sformatf("%s: read 0x%08x gave 0x%08x PSLVERR %b, expected 0x%08x mask 0x%08x",
                         where, args[0][31:0], data, slverr, args[1][31:0], mask));
        end
      end
    end else if (name == "push_retry") begin
      if (count != 2 || args[0] != 0) begin
        fail({where, ": bad arguments"});
      end else begin
        forever begin
          reg_write(ClientPage + RegDescLo, args[1][31:0], ProtPrivileged, slverr);
          reg_write(ClientPage + RegDescHi, args[1][63:32], ProtPrivileged, slverr);
          if (!slverr) break;
          repeat (RetryCycles) @(posedge clk);
        end
        log_line($sformatf("PUSH 0 %0d 0", cycle));
      end
    end else if (name == "wait") begin
      if (count != 1) fail({where, ": bad arguments"});
      else repeat (int'(args[0])) @(posedge clk);
    end else if (name == "wait_compl") begin
      longint unsigned start;
      longint unsigned limit;
      if (count < 2 || count > 3 || args[0] != 0) begin
        fail({where, ": bad arguments"});
      end else begin
        limit = count > 2 ? args[2] : max_cycles;
        start = cycle;
        while (completions < args[1] && cycle - start < limit) @(posedge clk);
        if (completions < args[1]) begin
          fail($sformatf("%s: %0d completions after %0d cycles, expected %0d", where,
                         completions, limit, args[1]));
        end
      end
    end else if (name == "dump") begin
      if (count != 2 || args[0][2:0] != '0) begin
        fail({where, ": bad arguments"});
      end else begin
        for (longint unsigned offset = 0; offset < args[1]; offset += 8) begin
          log_line($sformatf("MEM 0x%010x 0x%016x", args[0][39:0] + offset[39:0],
                             u_mem.read_word(args[0] + offset)));
        end
      end
    end else if (name == "end") begin
      if (count != 0) fail({where, ": bad arguments"});
      done = 1'b1;
    end else begin
      fail({where, ": unknown command"});
    end
  endtask

  // INTERPRETER
  initial begin
    int          cmd_fd;
    int          count;
    int          cut;
    bit          done;
    string       line;
    string       log_path;
    string       name;
    string       word1;
    string       word2;
    string       word3;
    string       word4;
    string       word5;
    string       word6;
    string       words     [1:MaxTokens];
    logic [31:0] id_value;
    logic        id_err;
    bit          number_ok;
    logic [63:0] value;

    rst_n = 1'b1;
    completions = 0;
    apb_reported = 0;
    failures = 0;
    line_number = 0;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = DefaultMaxCycles;
    if (!$value$plusargs("LOG=%s", log_path)) log_path = "ovf_gl.log";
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

    // power-on reset, released on a falling edge
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    repeat (PowerOnCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    reg_read(32'(RegId), id_value, id_err);
    if (id_err !== 1'b0 || id_value !== OvfIdValue) begin
      fail($sformatf("ID 0x%08x PSLVERR %b after reset", id_value, id_err));
    end

    done = 1'b0;
    while (!done && $fgets(line, cmd_fd) != 0) begin
      line_number++;
      cut = line.len();
      for (int i = line.len() - 1; i >= 0; i--) if (line[i] == "#") cut = i;
      if (cut == 0) line = "";
      else line = line.substr(0, cut - 1);
      // Words are counted here, because Verilator's $sscanf gives -1 when the
      // line ends before the format does. Icarus scans into single strings only.
      count = 0;
      for (int i = 0; i < line.len(); i++) begin
        if (!is_space(line[i]) && (i == 0 || is_space(line[i-1]))) count++;
      end
      void'($sscanf(line, "%s %s %s %s %s %s %s", name, word1, word2, word3, word4, word5, word6));
      words[1] = word1;
      words[2] = word2;
      words[3] = word3;
      words[4] = word4;
      words[5] = word5;
      words[6] = word6;
      if (count <= 0) continue;
      if (count > MaxTokens) begin
        fail($sformatf("line %0d: too many words", line_number));
        continue;
      end
      foreach (args[i]) args[i] = '0;
      for (int i = 1; i < count; i++) begin
        if (name != "mem_file") to_number(words[i], 1'b0, value, number_ok);
        args[i-1] = value;
        if (name != "mem_file" && !number_ok) begin
          fail($sformatf("line %0d: bad number %s", line_number, words[i]));
          count = -1;
        end
      end
      if (count > 0) execute(name, count - 1, words[1], done);
    end
    $fclose(cmd_fd);
    if (!done) fail($sformatf("%s ends without 'end'", cmd_path));
    repeat (2) @(posedge clk);
    finish_run();
  end

endmodule
