// Bus rules of the range-Doppler engine, checked at its APB and AXI ports.
module ovf_rdp_tb_monitor
  import ovf_bus_pkg::*, ovf_rdp_pkg::*;
#(
    parameter type apb_req_t = ovf_apb_req_t,
    parameter type apb_rsp_t = ovf_apb_rsp_t,
    parameter type axi_req_t = ovf_axi_req_t,
    parameter type axi_rsp_t = ovf_axi_rsp_t
) (
    input logic     clk_i,
    input logic     rst_ni,
    input apb_req_t apb_req_i,
    input apb_rsp_t apb_rsp_i,
    input axi_req_t axi_req_i,
    input axi_rsp_t axi_rsp_i,
    input logic     irq_i
);

  // Bookkeeping uses blocking updates on the clock edge.
  /* verilator lint_off BLKSEQ */

  localparam int unsigned MaxPushes = 4096;

  // An issued burst may take this many cycles to offer its first W beat,
  // since the W channel is fed from a buffer read after the AW decision.
  localparam int unsigned WStartCycles = 2;

  int              errors;
  string           last_error;
  longint unsigned cycle;
  int              log_fd;  // set by the top, 0 for no burst log
  bit              log_bursts;

  // window and pushes seen on APB
  logic [39:0] win_base;
  logic [39:0] win_limit;
  logic [31:0] desc_lo;
  logic [39:0] pushed[$];

  // outstanding bursts
  int unsigned reads_open;
  int unsigned writes_open;
  int unsigned aw_lens[$];
  int unsigned w_counts[$];
  int unsigned w_beats;
  longint unsigned ar_cycles[$];  // handshake cycles, for the latency
  longint unsigned aw_cycles[$];
  bit r_first;
  longint unsigned latency_max;

  // first-cycle tracking of address valids
  longint unsigned ar_since;
  longint unsigned aw_since;
  bit ar_was_valid;
  bit aw_was_valid;

  // after a bus error or a soft reset
  bit halted;
  longint unsigned halt_cycle;

  // previous-cycle copies for stability
  axi_req_t req_q;
  axi_rsp_t rsp_q;

  initial begin
    errors = 0;
    cycle = 0;
    log_fd = 0;
    log_bursts = 1'b0;
    win_base = '0;
    win_limit = '0;
    desc_lo = '0;
    reset_state();
  end

  // A rule broken again is counted, not reported again, so one fault does
  // not flood the log and stop the run.
  int unsigned seen[string];

  function automatic void note_error(string msg, string rule = "");
    string key;
    key = rule == "" ? msg : rule;
    if (seen.exists(key)) begin
      seen[key]++;
      return;
    end
    seen[key] = 1;
    errors++;
    last_error = msg;
    $display("[%0t] cycle %0d monitor: %s", $time, cycle, msg);
  endfunction

  function automatic void summary();
    foreach (seen[key]) begin
      if (log_fd != 0) $fdisplay(log_fd, "MONITOR %0d %s", seen[key], key);
    end
  endfunction

  function automatic void log_line(string text);
    if (log_fd != 0 && log_bursts) $fdisplay(log_fd, "%s", text);
  endfunction

  function automatic void reset_state();
    reads_open = 0;
    writes_open = 0;
    aw_lens.delete();
    w_counts.delete();
    ar_cycles.delete();
    aw_cycles.delete();
    w_beats = 0;
    r_first = 1'b1;
    ar_was_valid = 1'b0;
    aw_was_valid = 1'b0;
    halted = 1'b0;
    pushed.delete();
  endfunction

  function automatic bit is_pushed(input logic [39:0] addr);
    foreach (pushed[i]) if (pushed[i] == addr) return 1'b1;
    return 1'b0;
  endfunction

  // ADDRESS CHANNEL RULES
  function automatic void check_ax(input string name, input ovf_axi_ax_t ax, input longint unsigned since);
    logic [40:0] last_byte;
    last_byte = 41'(ax.addr) + 41'((int'(ax.len) + 1) * AxiBeatBytes) - 41'd1;
    if (ax.burst != AxiBurstIncr) note_error($sformatf("%s burst type %0d", name, ax.burst));
    if (ax.size != AxiSize64) note_error($sformatf("%s size %0d", name, ax.size));
    if (ax.len >= AxiMaxBurstBeats) note_error($sformatf("%s of %0d beats", name, ax.len + 1));
    if (ax.id != '0) note_error($sformatf("%s ID %0d", name, ax.id));
    if (ax.addr[2:0] != '0) note_error($sformatf("%s address 0x%010x not aligned", name, ax.addr));
    if (ax.addr[39:12] != last_byte[39:12] || last_byte[40]) begin
      note_error($sformatf("%s at 0x%010x of %0d beats crosses 4 KB", name, ax.addr, ax.len + 1));
    end
    if (ax.addr < win_base || 41'(win_limit) < last_byte) begin
      note_error($sformatf("%s at 0x%010x of %0d beats outside the window 0x%010x..0x%010x", name,
                           ax.addr, ax.len + 1, win_base, win_limit));
    end
    // One cycle of grace: the response is registered before the issue logic sees it.
    if (halted && since > halt_cycle + 1 && !(name == "AR" && ax.len == 7 && is_pushed(ax.addr))) begin
      note_error($sformatf("new %s at 0x%010x after a bus error or soft reset", name, ax.addr),
                 "new burst after a bus error or soft reset");
    end
  endfunction

  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      reset_state();
      if (axi_req_i.aw_valid !== 1'b0 || axi_req_i.w_valid !== 1'b0 ||
          axi_req_i.ar_valid !== 1'b0 || axi_req_i.b_ready !== 1'b0 ||
          axi_req_i.r_ready !== 1'b0) begin
        note_error("AXI valid or ready not low in reset");
      end
      if (apb_rsp_i.pready !== 1'b0) note_error("PREADY not low in reset");
      if (irq_i !== 1'b0) note_error("irq_o not low in reset");
    end else begin
      // APB
      if (apb_req_i.psel && apb_rsp_i.pready !== 1'b1) note_error("PREADY low");
      if (apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready) begin
        if (!apb_req_i.pwrite && apb_rsp_i.pslverr && apb_rsp_i.prdata != '0) begin
          note_error($sformatf("read of 0x%03x with PSLVERR returned 0x%08x", apb_req_i.paddr[11:0],
                               apb_rsp_i.prdata), "read with PSLVERR returned data");
        end
        if (apb_req_i.pwrite && !apb_rsp_i.pslverr) begin
          case (apb_req_i.paddr[11:0])
            RegWinBaseLo:  win_base[31:0] = apb_req_i.pwdata;
            RegWinBaseHi:  win_base[39:32] = apb_req_i.pwdata[7:0];
            RegWinLimitLo: win_limit[31:0] = apb_req_i.pwdata;
            RegWinLimitHi: win_limit[39:32] = apb_req_i.pwdata[7:0];
            RegDescLo:     desc_lo = apb_req_i.pwdata;
            RegDescHi: begin
              if (pushed.size() >= MaxPushes) void'(pushed.pop_front());
              pushed.push_back({apb_req_i.pwdata[7:0], desc_lo});
            end
            RegCtrl: begin
              if (apb_req_i.pwdata[0] && !halted) begin
                halted = 1'b1;
                halt_cycle = cycle;
              end
            end
            default: ;
          endcase
        end
      end

      // handshake stability
      if (req_q.ar_valid && !rsp_q.ar_ready &&
          (!axi_req_i.ar_valid || axi_req_i.ar != req_q.ar)) begin
        note_error("AR dropped or changed before its handshake");
      end
      if (req_q.aw_valid && !rsp_q.aw_ready &&
          (!axi_req_i.aw_valid || axi_req_i.aw != req_q.aw)) begin
        note_error("AW dropped or changed before its handshake");
      end
      if (req_q.w_valid && !rsp_q.w_ready && (!axi_req_i.w_valid || axi_req_i.w != req_q.w)) begin
        note_error("W dropped or changed before its handshake");
      end

      // ready for every burst outstanding
      if (reads_open != 0 && !axi_req_i.r_ready) note_error("RREADY low with a read outstanding");
      if (writes_open != 0 && !axi_req_i.b_ready) note_error("BREADY low with a write outstanding");
      if (aw_lens.size() != 0 && !axi_req_i.w_valid) begin
        if (w_beats != 0) begin
          note_error($sformatf("WVALID low after %0d of %0d beats of an issued write burst", w_beats,
                               aw_lens[0]), "WVALID low inside an issued write burst");
        end else if (cycle - aw_cycles[aw_cycles.size() - aw_lens.size()] > WStartCycles) begin
          note_error($sformatf("first W beat of an issued write burst not offered %0d cycles after its AW",
                               cycle - aw_cycles[aw_cycles.size() - aw_lens.size()]),
                     "first W beat of an issued write burst late");
        end
      end

      // address handshakes
      if (axi_req_i.ar_valid && !ar_was_valid) ar_since = cycle;
      if (axi_req_i.aw_valid && !aw_was_valid) aw_since = cycle;
      ar_was_valid = axi_req_i.ar_valid && !axi_rsp_i.ar_ready;
      aw_was_valid = axi_req_i.aw_valid && !axi_rsp_i.aw_ready;
      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready) begin
        check_ax("AR", axi_req_i.ar, ar_since);
        if (axi_req_i.ar.len == 7 && is_pushed(axi_req_i.ar.addr)) begin
          if (log_fd != 0) $fdisplay(log_fd, "FETCH %0d 0x%010x", ar_since, axi_req_i.ar.addr);
          halted = 1'b0;
        end
        log_line($sformatf("AR %0d 0x%010x %0d", cycle, axi_req_i.ar.addr, axi_req_i.ar.len + 1));
        reads_open++;
        ar_cycles.push_back(cycle);
      end
      if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) begin
        check_ax("AW", axi_req_i.aw, aw_since);
        log_line($sformatf("AW %0d 0x%010x %0d", cycle, axi_req_i.aw.addr, axi_req_i.aw.len + 1));
        writes_open++;
        aw_lens.push_back(int'(axi_req_i.aw.len) + 1);
        aw_cycles.push_back(cycle);
      end

      // write data
      if (axi_req_i.w_valid && axi_rsp_i.w_ready) begin
        if (!(axi_req_i.w.strb == 8'hff || (halted && axi_req_i.w.strb == 8'h00))) begin
          note_error($sformatf("WSTRB 0x%02x", axi_req_i.w.strb), "WSTRB not all ones");
        end
        w_beats++;
        if (axi_req_i.w.last) begin
          w_counts.push_back(w_beats);
          w_beats = 0;
        end
        if (aw_lens.size() != 0 && !axi_req_i.w.last && w_beats >= aw_lens[0]) begin
          note_error($sformatf("WLAST missing on beat %0d of a %0d-beat burst", w_beats, aw_lens[0]));
        end
      end
      while (aw_lens.size() != 0 && w_counts.size() != 0) begin
        if (aw_lens[0] != w_counts[0]) begin
          note_error($sformatf("WLAST after %0d beats of a %0d-beat burst", w_counts[0], aw_lens[0]));
        end
        void'(aw_lens.pop_front());
        void'(w_counts.pop_front());
      end

      // responses
      if (axi_rsp_i.r_valid && axi_req_i.r_ready) begin
        if (reads_open == 0) begin
          note_error("R beat without a read outstanding");
        end else begin
          if (r_first && cycle - ar_cycles[0] > latency_max) latency_max = cycle - ar_cycles[0];
          r_first = axi_rsp_i.r.last;
          if (axi_rsp_i.r.last) begin
            reads_open--;
            void'(ar_cycles.pop_front());
          end
        end
        if (axi_rsp_i.r.resp != AxiRespOkay && !halted) begin
          halted = 1'b1;
          halt_cycle = cycle;
        end
      end
      if (axi_rsp_i.b_valid && axi_req_i.b_ready) begin
        log_line($sformatf("B %0d 0x%010x %0d", cycle, 40'd0, axi_rsp_i.b.resp));
        if (writes_open == 0) begin
          note_error("B without a write outstanding");
        end else begin
          if (cycle - aw_cycles[0] > latency_max) latency_max = cycle - aw_cycles[0];
          writes_open--;
          void'(aw_cycles.pop_front());
        end
        if (axi_rsp_i.b.resp != AxiRespOkay && !halted) begin
          halted = 1'b1;
          halt_cycle = cycle;
        end
      end
    end
    req_q = axi_req_i;
    rsp_q = axi_rsp_i;
  end

endmodule
