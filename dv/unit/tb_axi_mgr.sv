// Unit testbench of the AXI manager against a memory model with random latency.
module tb_axi_mgr;
  import ovf_pkg::*, ovf_bus_pkg::*;

  localparam ovf_cfg_t Cfg = '{
    Clients: 4,
    Tracks: 64,
    Detections: 256,
    Lanes: 8,
    DescQueueDepth: 4,
    ComplQueueDepth: 4,
    AxiAddrWidth: 40,
    AxiIdWidth: 4
  };

  localparam int unsigned ClientCount = Cfg.Clients;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned ErrorLines = 0;  // every error is printed
  localparam int unsigned RandomReads = 150;  // per client
  localparam int unsigned RandomWrites = 60;  // per client
  localparam logic [63:0] WindowBase = 64'h10_0000_0000;
  localparam logic [63:0] WindowSize = 64'h10_0000;
  localparam logic [63:0] WriteOffset = 64'h8_0000;  // writes use the upper half
  localparam logic [63:0] ErrorPage = 64'h4_0000;  // this page answers SLVERR

  typedef struct packed {
    logic                   valid;
    logic [ClientWidth-1:0] client;
    logic [AddrWidth-1:0]   addr;
    logic [AddrWidth-1:0]   last;
  } check_slot_t;

  logic                           clk;
  logic                           rst_n;

  ovf_axi_req_t                   axi_req;
  ovf_axi_rsp_t                   axi_rsp;
  logic         [ClientCount-1:0] rd_req_valid;
  ovf_rd_req_t                    rd_req         [ClientCount];
  logic         [ClientCount-1:0] rd_req_ready;
  logic         [ClientCount-1:0] rd_beat_valid;
  ovf_rd_beat_t                   rd_beat;
  logic         [ClientCount-1:0] rd_outstanding;
  logic         [ClientCount-1:0] wr_req_valid;
  ovf_wr_req_t                    wr_req         [ClientCount];
  logic         [ClientCount-1:0] wr_req_ready;
  logic         [ClientCount-1:0] wr_beat_valid;
  ovf_wr_beat_t                   wr_beat        [ClientCount];
  logic         [ClientCount-1:0] wr_beat_ready;
  logic         [ClientCount-1:0] wr_resp_valid;
  logic                           wr_resp_error;
  logic         [ClientCount-1:0] wr_outstanding;
  logic                           rd_chk_valid;
  logic         [ClientWidth-1:0] rd_chk_client;
  logic         [  AddrWidth-1:0] rd_chk_addr;
  logic         [  AddrWidth-1:0] rd_chk_last;
  logic                           rd_chk_ok;
  logic                           wr_chk_valid;
  logic         [ClientWidth-1:0] wr_chk_client;
  logic         [  AddrWidth-1:0] wr_chk_addr;
  logic         [  AddrWidth-1:0] wr_chk_last;
  logic                           wr_chk_ok;
  check_slot_t                    rd_chk_next;
  check_slot_t                    wr_chk_next;
  logic                           rd_chk_load;
  logic                           wr_chk_load;

  ovf_axi_mgr #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .axi_req_o       (axi_req),
    .axi_rsp_i       (axi_rsp),
    .rd_req_valid_i  (rd_req_valid),
    .rd_req_i        (rd_req),
    .rd_req_ready_o  (rd_req_ready),
    .rd_beat_valid_o (rd_beat_valid),
    .rd_beat_o       (rd_beat),
    .rd_outstanding_o(rd_outstanding),
    .wr_req_valid_i  (wr_req_valid),
    .wr_req_i        (wr_req),
    .wr_req_ready_o  (wr_req_ready),
    .wr_beat_valid_i (wr_beat_valid),
    .wr_beat_i       (wr_beat),
    .wr_beat_ready_o (wr_beat_ready),
    .wr_resp_valid_o (wr_resp_valid),
    .wr_resp_error_o (wr_resp_error),
    .wr_outstanding_o(wr_outstanding),
    .rd_chk_valid_o  (rd_chk_valid),
    .rd_chk_client_o (rd_chk_client),
    .rd_chk_addr_o   (rd_chk_addr),
    .rd_chk_last_o   (rd_chk_last),
    .rd_chk_load_o   (rd_chk_load),
    .rd_chk_next_valid_o (rd_chk_next.valid),
    .rd_chk_next_client_o(rd_chk_next.client),
    .rd_chk_next_addr_o  (rd_chk_next.addr),
    .rd_chk_next_last_o  (rd_chk_next.last),
    .rd_chk_ok_i     (rd_chk_ok),
    .wr_chk_valid_o  (wr_chk_valid),
    .wr_chk_client_o (wr_chk_client),
    .wr_chk_addr_o   (wr_chk_addr),
    .wr_chk_last_o   (wr_chk_last),
    .wr_chk_load_o   (wr_chk_load),
    .wr_chk_next_valid_o (wr_chk_next.valid),
    .wr_chk_next_client_o(wr_chk_next.client),
    .wr_chk_next_addr_o  (wr_chk_next.addr),
    .wr_chk_next_last_o  (wr_chk_next.last),
    .wr_chk_ok_i     (wr_chk_ok)
  );

  // CLOCK, WATCHDOG AND ERRORS
  `include "ovf_tb_unit_common.svh"

  // WINDOWS AND GUARD MODEL
  function automatic logic [63:0] base_of(int c);
    return WindowBase + 64'(c) * WindowSize;
  endfunction

  function automatic logic [63:0] limit_of(int c);
    return base_of(c) + WindowSize - 1;
  endfunction

  function automatic logic in_window(int c, logic [63:0] first, logic [63:0] last);
    return first <= last && first >= base_of(c) && last <= limit_of(c);
  endfunction

  // As in the partition guard, each check is answered from a copy of the
  // slot loaded from the next-slot outputs, and the copy must follow the slot.
  check_slot_t rd_copy;
  check_slot_t wr_copy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_copy <= '0;
      wr_copy <= '0;
    end else begin
      if (rd_chk_load) rd_copy <= rd_chk_next;
      if (wr_chk_load) wr_copy <= wr_chk_next;
    end
  end

  assign rd_chk_ok = in_window(int'(rd_copy.client), rd_copy.addr, rd_copy.last);
  assign wr_chk_ok = in_window(int'(wr_copy.client), wr_copy.addr, wr_copy.last);

  always @(negedge clk) begin
    if (rst_n && (rd_copy.valid != rd_chk_valid
                  || rd_chk_valid && rd_copy != {1'b1, rd_chk_client, rd_chk_addr, rd_chk_last})) begin
      fail($sformatf("read slot copy %p, slot %0b %0d %h %h", rd_copy, rd_chk_valid, rd_chk_client,
                     rd_chk_addr, rd_chk_last));
    end
    if (rst_n && (wr_copy.valid != wr_chk_valid
                  || wr_chk_valid && wr_copy != {1'b1, wr_chk_client, wr_chk_addr, wr_chk_last})) begin
      fail($sformatf("write slot copy %p, slot %0b %0d %h %h", wr_copy, wr_chk_valid, wr_chk_client,
                     wr_chk_addr, wr_chk_last));
    end
  end

  function automatic logic [63:0] pattern(logic [63:0] addr);
    return {addr[31:0] ^ 32'h5a5a_0f0f, addr[39:8]};
  endfunction

  function automatic logic slverr_at(int c, logic [63:0] addr);
    return addr >= base_of(c) + ErrorPage && addr < base_of(c) + ErrorPage + 64'h1000;
  endfunction

  // MEMORY MODEL
  int unsigned ar_ready_pct = 70;
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 70;
  int unsigned r_valid_pct = 80;
  int unsigned max_latency = 40;
  bit          hold_r = 1'b0;
  bit          eager = 1'b0;  // clients present requests without gaps

  typedef struct {
    int          id;
    logic [63:0] addr;
    int          beats;
    int          sent;
    longint      ready_at;
  } burst_t;

  burst_t            rd_bursts         [ClientCount]          [$];
  burst_t            aw_queue          [          $];
  ovf_axi_w_t        w_waiting         [          $];
  burst_t            b_queue           [ClientCount]          [$];
  logic       [63:0] memory            [logic         [63:0]];
  int                bus_rd_outstanding[ClientCount];
  int                bus_wr_outstanding[ClientCount];
  int                ar_log            [          $];
  int                max_rd_seen       [ClientCount];
  int                max_wr_seen       [ClientCount];

  function automatic void check_ax(ovf_axi_ax_t ax, string kind);
    automatic int c = int'(ax.id);
    automatic logic [63:0] addr = 64'(ax.addr);
    automatic logic [63:0] last = addr + 64'(ax.len) * 8 + 7;
    if (c >= ClientCount) fail($sformatf("%s id %0d", kind, c));
    if (ax.len > 15) fail($sformatf("%s len %0d", kind, ax.len));
    if (ax.size != AxiSize64 || ax.burst != AxiBurstIncr) fail($sformatf("%s size or burst", kind));
    if (ax.prot != 3'b010 || ax.cache != 0 || ax.lock != 0 || ax.qos != 0)
      fail($sformatf("%s attributes", kind));
    if (addr[63:12] != last[63:12]) fail($sformatf("%s crosses 4 KB at %h", kind, addr));
    if (!in_window(c, addr, last))
      fail($sformatf("%s outside the window of %0d at %h", kind, c, addr));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      for (int c = 0; c < ClientCount; c++) begin
        rd_bursts[c].delete();
        b_queue[c].delete();
        bus_rd_outstanding[c] = 0;
        bus_wr_outstanding[c] = 0;
      end
      aw_queue.delete();
      w_waiting.delete();
    end else begin
      // AR
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        burst_t b;
        check_ax(axi_req.ar, "AR");
        b.id = int'(axi_req.ar.id);
        b.addr = 64'(axi_req.ar.addr);
        b.beats = int'(axi_req.ar.len) + 1;
        b.sent = 0;
        b.ready_at = cycle + longint'($urandom_range(max_latency, 1));
        rd_bursts[b.id].push_back(b);
        ar_log.push_back(b.id);
        bus_rd_outstanding[b.id]++;
        if (bus_rd_outstanding[b.id] > max_rd_seen[b.id])
          max_rd_seen[b.id] = bus_rd_outstanding[b.id];
        if (bus_rd_outstanding[b.id] > AxiMaxOutstanding) fail("more than four reads outstanding");
      end
      axi_rsp.ar_ready <= ($urandom_range(99) < ar_ready_pct);

      // R, beats of different IDs interleave
      axi_rsp.r_valid  <= 1'b0;
      if (!hold_r && $urandom_range(99) < r_valid_pct) begin
        automatic int start = $urandom_range(ClientCount - 1);
        for (int k = 0; k < ClientCount; k++) begin
          automatic int c = (start + k) % ClientCount;
          if (rd_bursts[c].size() > 0 && rd_bursts[c][0].ready_at <= cycle) begin
            automatic logic [63:0] addr = rd_bursts[c][0].addr + 64'(rd_bursts[c][0].sent) * 8;
            automatic logic        bad = slverr_at(c, rd_bursts[c][0].addr);
            axi_rsp.r_valid <= 1'b1;
            axi_rsp.r.id    <= 4'(c);
            axi_rsp.r.data  <= bad ? 64'd0 : pattern(addr);
            axi_rsp.r.resp  <= bad ? AxiRespSlverr : AxiRespOkay;
            rd_bursts[c][0].sent++;
            axi_rsp.r.last <= (rd_bursts[c][0].sent == rd_bursts[c][0].beats);
            if (rd_bursts[c][0].sent == rd_bursts[c][0].beats) begin
              void'(rd_bursts[c].pop_front());
              bus_rd_outstanding[c]--;
            end
            break;
          end
        end
      end

      // AW and W
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        burst_t b;
        check_ax(axi_req.aw, "AW");
        b.id = int'(axi_req.aw.id);
        b.addr = 64'(axi_req.aw.addr);
        b.beats = int'(axi_req.aw.len) + 1;
        b.sent = 0;
        b.ready_at = 0;
        aw_queue.push_back(b);
        bus_wr_outstanding[b.id]++;
        if (bus_wr_outstanding[b.id] > max_wr_seen[b.id])
          max_wr_seen[b.id] = bus_wr_outstanding[b.id];
        if (bus_wr_outstanding[b.id] > AxiMaxOutstanding) fail("more than four writes outstanding");
      end
      axi_rsp.aw_ready <= ($urandom_range(99) < aw_ready_pct);

      // W may run ahead of its AW, so beats wait here for their address
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (axi_req.w.strb != 8'hff) fail("partial strobe");
        w_waiting.push_back(axi_req.w);
      end
      while (aw_queue.size() > 0 && w_waiting.size() > 0) begin
        automatic ovf_axi_w_t  w    = w_waiting.pop_front();
        automatic logic [63:0] addr = aw_queue[0].addr + 64'(aw_queue[0].sent) * 8;
        if (!slverr_at(aw_queue[0].id, aw_queue[0].addr)) memory[addr] = w.data;
        aw_queue[0].sent++;
        if (w.last != (aw_queue[0].sent == aw_queue[0].beats)) fail("WLAST misplaced");
        if (aw_queue[0].sent == aw_queue[0].beats) begin
          automatic burst_t b = aw_queue.pop_front();
          b.ready_at = cycle + longint'($urandom_range(max_latency, 1));
          b_queue[b.id].push_back(b);
        end
      end
      axi_rsp.w_ready <= ($urandom_range(99) < w_ready_pct);

      // B
      axi_rsp.b_valid <= 1'b0;
      begin
        automatic int start = $urandom_range(ClientCount - 1);
        for (int k = 0; k < ClientCount; k++) begin
          automatic int c = (start + k) % ClientCount;
          if (b_queue[c].size() > 0 && b_queue[c][0].ready_at <= cycle) begin
            automatic burst_t b = b_queue[c].pop_front();
            axi_rsp.b_valid <= 1'b1;
            axi_rsp.b.id    <= 4'(c);
            axi_rsp.b.resp  <= slverr_at(c, b.addr) ? AxiRespSlverr : AxiRespOkay;
            bus_wr_outstanding[c]--;
            break;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (!axi_req.r_ready) fail("RREADY low");
      if (!axi_req.b_ready) fail("BREADY low");
    end
  end

  // READ CLIENTS
  typedef struct {
    logic [63:0] data;
    logic        error;
    logic        last;
  } beat_t;

  ovf_rd_req_t rd_todo       [ClientCount] [$];
  beat_t       rd_expect     [ClientCount] [$];
  int          rd_beats_seen [ClientCount];
  int          rd_errors_seen[ClientCount];

  // Expected beats of one request, burst by burst as the manager splits it
  function automatic void expect_read(int c, ovf_rd_req_t req);
    automatic logic [63:0] addr = req.addr;
    automatic int          left = int'(req.beats);
    while (left > 0) begin
      automatic int          room = int'((64'h1000 - {52'b0, addr[11:0]}) >> 3);
      automatic int          beats = (left < room) ? left : room;
      automatic logic [63:0] last = addr + 64'(beats) * 8 - 1;
      automatic logic        ok = in_window(c, addr, last);
      for (int b = 0; b < beats; b++) begin
        beat_t e;
        e.error = !ok || slverr_at(c, addr);
        e.data  = e.error ? 64'd0 : pattern(addr + 64'(b) * 8);
        e.last  = (b == beats - 1) && (beats == left);
        rd_expect[c].push_back(e);
      end
      left -= beats;
      addr = last + 1;
    end
  endfunction

  for (genvar c = 0; c < ClientCount; c++) begin : g_rd_client
    logic        valid_q;
    ovf_rd_req_t req_q;

    assign rd_req_valid[c] = valid_q;
    assign rd_req[c]       = req_q;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
        req_q   <= '0;
      end else begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          valid_q <= 1'b0;
        end
        if ((!rd_req_valid[c] || rd_req_ready[c]) && rd_todo[c].size() > 0
            && (eager || $urandom_range(
            3
          ) != 0)) begin
          automatic ovf_rd_req_t r = rd_todo[c].pop_front();
          expect_read(c, r);
          valid_q <= 1'b1;
          req_q   <= r;
        end
        if (rd_beat_valid[c]) begin
          rd_beats_seen[c]++;
          if (rd_beat.error) rd_errors_seen[c]++;
          if (rd_expect[c].size() == 0) begin
            fail($sformatf("unexpected read beat of client %0d", c));
          end else begin
            automatic beat_t e = rd_expect[c].pop_front();
            if (rd_beat.error != e.error || rd_beat.last != e.last
                || (!e.error && rd_beat.data != e.data)) begin
              fail($sformatf(
                   "client %0d beat: got %h err %0d last %0d, expected %h err %0d last %0d",
                   c,
                   rd_beat.data,
                   rd_beat.error,
                   rd_beat.last,
                   e.data,
                   e.error,
                   e.last
                   ));
            end
          end
        end
      end
    end
  end

  // WRITE CLIENTS
  ovf_wr_req_t         wr_todo       [ClientCount]          [$];
  ovf_wr_beat_t        wr_data       [ClientCount]          [$];
  logic                wr_expect     [ClientCount]          [$];  // expected error flag per request
  logic         [63:0] wr_golden     [logic         [63:0]];
  int                  wr_resp_seen  [ClientCount];
  int                  wr_errors_seen[ClientCount];

  function automatic logic [63:0] write_value(int c, logic [63:0] addr);
    return {addr[31:0], 24'h00c0de, 8'(c)};
  endfunction

  for (genvar c = 0; c < ClientCount; c++) begin : g_wr_client
    logic         req_valid_q;
    ovf_wr_req_t  req_q;
    logic         beat_valid_q;
    ovf_wr_beat_t beat_q;

    assign wr_req_valid[c]  = req_valid_q;
    assign wr_req[c]        = req_q;
    assign wr_beat_valid[c] = beat_valid_q;
    assign wr_beat[c]       = beat_q;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_valid_q <= 1'b0;
        req_q <= '0;
        beat_valid_q <= 1'b0;
        beat_q <= '0;
      end else begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          automatic ovf_wr_req_t r = wr_req[c];
          automatic logic [63:0] last = r.addr + 64'(r.beats) * 8 - 1;
          automatic logic ok = in_window(c, r.addr, last);
          req_valid_q <= 1'b0;
          wr_expect[c].push_back(!ok || slverr_at(c, r.addr));
          for (int b = 0; b < int'(r.beats); b++) begin
            ovf_wr_beat_t w;
            w.data = write_value(c, r.addr + 64'(b) * 8);
            w.last = (b == int'(r.beats) - 1);
            wr_data[c].push_back(w);
            if (ok && !slverr_at(c, r.addr)) wr_golden[r.addr+64'(b)*8] = w.data;
          end
        end
        if ((!wr_req_valid[c] || wr_req_ready[c]) && wr_todo[c].size() > 0 && $urandom_range(
            3
          ) != 0) begin
          req_valid_q <= 1'b1;
          req_q <= wr_todo[c].pop_front();
        end
        // The head beat is offered with random gaps and held until taken
        if (wr_beat_valid[c] && wr_beat_ready[c]) begin
          void'(wr_data[c].pop_front());
        end
        if (!wr_beat_valid[c] || wr_beat_ready[c]) begin
          if (wr_data[c].size() > 0 && $urandom_range(4) != 0) begin
            beat_valid_q <= 1'b1;
            beat_q <= wr_data[c][0];
          end else begin
            beat_valid_q <= 1'b0;
          end
        end
        if (wr_resp_valid[c]) begin
          wr_resp_seen[c]++;
          if (wr_resp_error) wr_errors_seen[c]++;
          if (wr_expect[c].size() == 0) begin
            fail($sformatf("unexpected write response of client %0d", c));
          end else begin
            automatic logic e = wr_expect[c].pop_front();
            if (wr_resp_error != e)
              fail($sformatf(
                   "client %0d write response error %0d, expected %0d", c, wr_resp_error, e));
          end
        end
      end
    end
  end

  // STIMULUS HELPERS
  task automatic wait_idle(int limit);
    automatic int waited = 0;
    forever begin
      automatic bit busy = 1'b0;
      for (int c = 0; c < ClientCount; c++) begin
        busy |= rd_todo[c].size() > 0 || rd_expect[c].size() > 0 || rd_req_valid[c];
        busy |= wr_todo[c].size() > 0 || wr_expect[c].size() > 0 || wr_req_valid[c];
      end
      busy |= (rd_outstanding != '0) || (wr_outstanding != '0);
      if (!busy) break;
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail("traffic did not drain");
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic logic [63:0] random_read_addr(int c);
    logic [63:0] offset;
    case ($urandom_range(
      5
    ))
      0:
      offset = 64'h1000 * 64'($urandom_range(60)) - 64'(8 * $urandom_range(15));  // near a page end
      1: offset = WindowSize - 64'(8 * $urandom_range(40));  // window end
      2: offset = ErrorPage + 64'(8 * $urandom_range(500));  // SLVERR page
      3: offset = -64'(8 * $urandom_range(1, 40));  // below the window
      default: offset = 64'(8 * $urandom_range(32'h1_fff0));
    endcase
    return base_of(c) + offset;
  endfunction

  // TESTS
  logic [63:0] wr_next[ClientCount];

  initial begin
    automatic bit ok = 1'b1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Round robin: four clients, one-beat reads, no backpressure
    ar_ready_pct = 100;
    hold_r = 1'b1;
    eager = 1'b1;
    for (int c = 0; c < ClientCount; c++) begin
      for (int k = 0; k < 2; k++) begin
        ovf_rd_req_t r;
        r.addr  = base_of(c) + 64'(k * 64);
        r.beats = 5'd1;
        rd_todo[c].push_back(r);
      end
    end
    // All four requests must be presented in the same cycle
    @(posedge clk);
    repeat (30) @(posedge clk);
    hold_r = 1'b0;
    wait_idle(2000);
    begin
      automatic int order[8] = '{0, 1, 2, 3, 0, 1, 2, 3};
      if (ar_log.size() != 8) fail($sformatf("round robin: %0d bursts", ar_log.size()));
      for (int i = 0; i < 8 && i < ar_log.size(); i++) begin
        if (ar_log[i] != order[i]) begin
          fail($sformatf("round robin: burst %0d went to client %0d", i, ar_log[i]));
        end
      end
    end
    $display("round robin checked");

    // Outstanding limit: six reads of one client while R is held
    hold_r = 1'b1;
    ar_log.delete();
    for (int k = 0; k < 6; k++) begin
      ovf_rd_req_t r;
      r.addr  = base_of(1) + 64'(k * 256);
      r.beats = 5'd16;
      rd_todo[1].push_back(r);
    end
    repeat (100) @(posedge clk);
    if (ar_log.size() != AxiMaxOutstanding)
      fail($sformatf("outstanding limit: %0d bursts", ar_log.size()));
    if (!rd_outstanding[1]) fail("rd_outstanding low with bursts in flight");
    hold_r = 1'b0;
    wait_idle(5000);
    if (ar_log.size() != 6) fail("held reads did not complete");
    $display("outstanding limit checked");

    // Split at 4 KB with the second part refused at the window end
    begin
      ovf_rd_req_t r;
      r.addr  = limit_of(2) + 1 - 64'h20;
      r.beats = 5'd16;
      rd_todo[2].push_back(r);
      r.addr  = base_of(2) + 64'h2ff0;
      r.beats = 5'd10;
      rd_todo[2].push_back(r);
      r.addr  = base_of(2) - 64'h40;  // first part refused, second granted
      r.beats = 5'd16;
      rd_todo[2].push_back(r);
    end
    wait_idle(5000);
    $display("split and refusal checked");

    // Random reads and writes of every client, AW held back more than W so
    // that write data often runs ahead of its address
    ar_ready_pct = 70;
    aw_ready_pct = 30;
    w_ready_pct = 90;
    eager = 1'b0;
    for (int c = 0; c < ClientCount; c++) begin
      wr_next[c] = base_of(c) + WriteOffset;
      for (int k = 0; k < RandomReads; k++) begin
        ovf_rd_req_t r;
        r.addr  = random_read_addr(c);
        r.beats = 5'($urandom_range(16, 1));
        rd_todo[c].push_back(r);
      end
      for (int k = 0; k < RandomWrites; k++) begin
        ovf_wr_req_t  w;
        automatic int beats = $urandom_range(16, 1);
        case ($urandom_range(
          7
        ))
          0: w.addr = base_of(c) - 64'h1000;  // refused
          1: w.addr = base_of(c) + ErrorPage + 64'(8 * $urandom_range(100));
          default: begin
            if ((wr_next[c][11:0] >> 3) + 12'(beats) > 12'd512) begin
              wr_next[c] = {wr_next[c][63:12] + 1'b1, 12'h000};
            end
            w.addr = wr_next[c];
            wr_next[c] += 64'(beats) * 8;
          end
        endcase
        w.beats = 5'(beats);
        wr_todo[c].push_back(w);
      end
    end
    wait_idle(150_000);

    foreach (wr_golden[a]) begin
      if (!memory.exists(a) || memory[a] != wr_golden[a]) begin
        if (ok) fail($sformatf("memory at %h holds wrong data", a));
        ok = 1'b0;
      end
    end
    foreach (memory[a]) begin
      if (!wr_golden.exists(a)) fail($sformatf("unexpected write at %h", a));
    end
    for (int c = 0; c < ClientCount; c++) begin
      $display(
        "client %0d: %0d read beats (%0d errors), %0d write responses (%0d errors), peak %0d reads and %0d writes on the bus",
        c, rd_beats_seen[c], rd_errors_seen[c], wr_resp_seen[c], wr_errors_seen[c], max_rd_seen[c],
        max_wr_seen[c]);
      if (rd_errors_seen[c] == 0 || wr_errors_seen[c] == 0) fail("no error case was exercised");
      if (rd_expect[c].size() != 0 || wr_expect[c].size() != 0) fail("responses missing");
    end
    if (rd_outstanding != '0 || wr_outstanding != '0) fail("outstanding flags stuck");
    if (w_waiting.size() != 0) fail("write data without an address");

    // Reset in mid-traffic, then traffic from the first cycle after it
    for (int c = 0; c < ClientCount; c++) begin
      for (int k = 0; k < 20; k++) begin
        ovf_rd_req_t r;
        ovf_wr_req_t w;
        r.addr  = random_read_addr(c);
        r.beats = 5'($urandom_range(16, 1));
        rd_todo[c].push_back(r);
        w.addr  = base_of(c) + WriteOffset + 64'h1000 * 64'(k);
        w.beats = 5'($urandom_range(16, 1));
        wr_todo[c].push_back(w);
      end
    end
    repeat (300) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    for (int c = 0; c < ClientCount; c++) begin
      rd_todo[c].delete();
      rd_expect[c].delete();
      wr_todo[c].delete();
      wr_expect[c].delete();
      wr_data[c].delete();
    end
    memory.delete();
    wr_golden.delete();
    repeat (3) begin
      @(negedge clk);
      if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid) fail("AXI valid during reset");
      if (axi_req.r_ready || axi_req.b_ready) fail("AXI ready during reset");
      if (rd_req_ready != '0 || wr_req_ready != '0 || wr_beat_ready != '0)
        fail("request taken during reset");
    end
    rst_n = 1'b1;
    for (int c = 0; c < ClientCount; c++) begin
      ovf_rd_req_t r;
      ovf_wr_req_t w;
      r.addr  = base_of(c) + 64'h0ff0;
      r.beats = 5'd16;
      rd_todo[c].push_back(r);
      w.addr  = base_of(c) + WriteOffset + 64'h80;
      w.beats = 5'd16;
      wr_todo[c].push_back(w);
    end
    wait_idle(5000);
    foreach (wr_golden[a]) begin
      if (!memory.exists(a) || memory[a] != wr_golden[a])
        fail($sformatf("after reset: memory at %h", a));
    end
    if (wr_golden.size() != 64) fail("writes after reset missing");
    $display("reset in mid-traffic checked");

    finish_test();
  end

endmodule
