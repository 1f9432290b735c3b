// Bus protocol and partition window checks of the testbench.
// The checker looks at parts of the bus structs only.
/* verilator lint_off UNUSEDSIGNAL */
module ovf_tb_check
  import ovf_pkg::*, ovf_bus_pkg::*;
#(
    parameter ovf_cfg_t Cfg       = OvfDefaultCfg,
    parameter type      apb_req_t = ovf_apb_req_t,
    parameter type      apb_rsp_t = ovf_apb_rsp_t,
    parameter type      axi_req_t = ovf_axi_req_t,
    parameter type      axi_rsp_t = ovf_axi_rsp_t
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input apb_req_t                   apb_req_i,
    input apb_rsp_t                   apb_rsp_i,
    input axi_req_t                   axi_req_i,
    input axi_rsp_t                   axi_rsp_i,
    input logic     [Cfg.Clients-1:0] irq_i
);

  localparam int unsigned NumIds = 16;
  localparam int unsigned WriteFifoLen = 64;
  localparam int unsigned CountWidth = 8;
  localparam int unsigned PageWidth = ApbDecodeWidth - 12;
  localparam logic [2:0] AxiProtData = 3'b010;  // unprivileged, non-secure, data

  int    errors;
  string last_error;

  initial errors = 0;

  function automatic void note_error(string msg);
    errors++;
    last_error = msg;
    $display("[%0t] CHECK: %s", $time, msg);
  endfunction

  // BURST GEOMETRY
  function automatic bit crosses_4k(input logic [63:0] addr, input logic [7:0] len);
    return 64'(addr[11:0]) + (64'(len) + 64'd1) * 64'(AxiBeatBytes) > 64'(AxiBoundaryBytes);
  endfunction

  function automatic logic [63:0] last_byte(input logic [63:0] addr, input logic [7:0] len);
    return addr + (64'(len) + 64'd1) * AxiBeatBytes - 64'd1;
  endfunction

  // PARTITION WINDOW SHADOW
  // Built from the APB writes seen on the bus, so it follows every writer.
  // Staged and committed windows reset to base 0 and limit 0, which no
  // burst fits.
  logic        [MaxClients-1:0][63:0] stage_base;
  logic        [MaxClients-1:0][63:0] stage_limit;
  logic        [MaxClients-1:0][63:0] window_base;
  logic        [MaxClients-1:0][63:0] window_limit;

  logic                               apb_done;
  logic        [ PageWidth-1:0]       apb_page;
  logic        [          11:0]       apb_offset;
  logic        [          11:0]       stage_offset;
  int unsigned                        stage_client;
  logic                               stage_hit;

  assign apb_done   = apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready;
  assign apb_page   = apb_req_i.paddr[ApbDecodeWidth-1:12];
  assign apb_offset = apb_req_i.paddr[11:0];

  always_comb begin
    stage_client = 0;
    stage_offset = '0;
    stage_hit = int'(apb_offset) >= int'(RegStageBase) &&
                int'(apb_offset) < int'(RegStageBase) + int'(MaxClients * RegPartStride);
    if (stage_hit) begin
      stage_client = (int'(apb_offset) - int'(RegStageBase)) / int'(RegPartStride);
      stage_offset = 12'((int'(apb_offset) - int'(RegStageBase)) % int'(RegPartStride));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_base   <= '0;
      stage_limit  <= '0;
      window_base  <= '0;
      window_limit <= '0;
    end else if (apb_done && apb_req_i.pwrite && !apb_rsp_i.pslverr && apb_page == '0) begin
      if (stage_hit) begin
        unique case (stage_offset)
          PartBaseLo: stage_base[stage_client][31:0] <= apb_req_i.pwdata;
          PartBaseHi: stage_base[stage_client][63:32] <= apb_req_i.pwdata;
          PartLimitLo: stage_limit[stage_client][31:0] <= apb_req_i.pwdata;
          PartLimitHi: stage_limit[stage_client][63:32] <= apb_req_i.pwdata;
          default: ;
        endcase
      end
      if (apb_offset == RegCommit && apb_req_i.pwdata < MaxClients) begin
        window_base[apb_req_i.pwdata[ClientWidth-1:0]]  <= stage_base[apb_req_i.pwdata[ClientWidth-1:0]];
        window_limit[apb_req_i.pwdata[ClientWidth-1:0]] <= stage_limit[apb_req_i.pwdata[ClientWidth-1:0]];
      end
    end
  end

  function automatic bit in_window(input logic [3:0] id, input logic [63:0] addr,
                                   input logic [7:0] len);
    if (int'(id) >= int'(Cfg.Clients)) return 1'b0;
    return addr >= window_base[id] && last_byte(addr, len) <= window_limit[id];
  endfunction

  // OUTSTANDING BURSTS PER ID
  logic [NumIds-1:0][CountWidth-1:0] reads_open;
  logic [NumIds-1:0][CountWidth-1:0] writes_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_open  <= '0;
      writes_open <= '0;
    end else begin
      for (int i = 0; i < NumIds; i++) begin
        reads_open[i] <= reads_open[i]
            + CountWidth'(axi_req_i.ar_valid && axi_rsp_i.ar_ready && int'(axi_req_i.ar.id) == i)
            - CountWidth'(axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r.last &&
                          int'(axi_rsp_i.r.id) == i);
        writes_open[i] <= writes_open[i]
            + CountWidth'(axi_req_i.aw_valid && axi_rsp_i.aw_ready && int'(axi_req_i.aw.id) == i)
            - CountWidth'(axi_rsp_i.b_valid && axi_req_i.b_ready && int'(axi_rsp_i.b.id) == i);
      end
    end
  end

  // WRITE DATA ORDER
  logic [        WriteFifoLen-1:0][7:0] write_len;
  logic [$clog2(WriteFifoLen)-1:0]      write_head;
  logic [$clog2(WriteFifoLen)-1:0]      write_tail;
  logic [  $clog2(WriteFifoLen):0]      write_count;
  logic [                     7:0]      write_beat;
  logic                                 aw_fire;
  logic                                 w_fire;
  logic                                 w_has_addr;
  logic [                     7:0]      w_len;

  assign aw_fire    = axi_req_i.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire     = axi_req_i.w_valid && axi_rsp_i.w_ready;
  assign w_has_addr = write_count != 0 || aw_fire;
  assign w_len      = write_count != 0 ? write_len[write_head] : axi_req_i.aw.len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_len   <= '0;
      write_head  <= '0;
      write_tail  <= '0;
      write_count <= '0;
      write_beat  <= '0;
    end else begin
      if (aw_fire) begin
        write_len[write_tail] <= axi_req_i.aw.len;
        write_tail <= write_tail + 1'b1;
      end
      if (w_fire && w_has_addr) begin
        if (write_beat == w_len) begin
          write_beat <= '0;
          write_head <= write_head + 1'b1;
        end else begin
          write_beat <= write_beat + 1'b1;
        end
      end
      write_count <= write_count + $bits(
          write_count
      )'(aw_fire) - $bits(
          write_count
      )'(w_fire && w_has_addr && write_beat == w_len);
    end
  end

  // ADDRESS WATCHES AND FORBIDDEN RANGES
  // The command thread arms them. A watch stamps every address handshake
  // that touches its range. A forbidden range fails every request that
  // starts in it from its first cycle on, where a request starts in the
  // first cycle of its VALID.
  localparam int unsigned Watches = 8;

  typedef struct {
    bit              on_write;
    logic [63:0]     low;
    logic [63:0]     high;
    longint unsigned from;
  } addr_rule_t;

  addr_rule_t      watch_rules    [Watches];
  bit              watch_armed    [Watches];
  longint unsigned watch_hits     [Watches][$];
  addr_rule_t      forbidden      [$];
  longint unsigned now;            // cycles since time 0, never reset
  longint unsigned last_busy;      // last cycle with a handshake on any channel
  logic            ar_waiting;
  logic            aw_waiting;

  initial begin
    now = 0;
    last_busy = 0;
    ar_waiting = 1'b0;
    aw_waiting = 1'b0;
    foreach (watch_armed[i]) watch_armed[i] = 1'b0;
  end

  task automatic watch(input int unsigned index, input bit on_write, input logic [63:0] low,
                       input logic [63:0] high);
    watch_rules[index] = '{on_write: on_write, low: low, high: high, from: now};
    watch_armed[index] = 1'b1;
    watch_hits[index].delete();
  endtask

  function automatic int unsigned watch_count(input int unsigned index);
    return watch_hits[index].size();
  endfunction

  function automatic longint unsigned watch_hit(input int unsigned index, input int unsigned hit);
    return watch_hits[index][hit];
  endfunction

  task automatic forbid(input bit on_write, input logic [63:0] low, input logic [63:0] high,
                        input longint unsigned grace);
    forbidden.push_back('{on_write: on_write, low: low, high: high, from: now + grace});
  endtask

  function automatic bit touches(input addr_rule_t rule, input logic [63:0] addr,
                                 input logic [7:0] len);
    return addr <= rule.high && last_byte(addr, len) >= rule.low;
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin
    bit          fire;
    bit          start;
    logic [ 3:0] id;
    logic [63:0] addr;
    logic [ 7:0] len;

    now++;
    if (rst_ni) begin
      if (aw_fire || w_fire || (axi_req_i.ar_valid && axi_rsp_i.ar_ready) ||
          (axi_rsp_i.r_valid && axi_req_i.r_ready) || (axi_rsp_i.b_valid && axi_req_i.b_ready)) begin
        last_busy = now;
      end
      for (int write = 0; write < 2; write++) begin
        fire  = write != 0 ? aw_fire : axi_req_i.ar_valid && axi_rsp_i.ar_ready;
        start = write != 0 ? axi_req_i.aw_valid && !aw_waiting : axi_req_i.ar_valid && !ar_waiting;
        id    = write != 0 ? 4'(axi_req_i.aw.id) : 4'(axi_req_i.ar.id);
        addr  = write != 0 ? 64'(axi_req_i.aw.addr) : 64'(axi_req_i.ar.addr);
        len   = write != 0 ? axi_req_i.aw.len : axi_req_i.ar.len;
        for (int i = 0; i < Watches; i++) begin
          if (fire && watch_armed[i] && watch_rules[i].on_write == (write != 0) &&
              touches(watch_rules[i], addr, len)) begin
            watch_hits[i].push_back(now);
          end
        end
        foreach (forbidden[i]) begin
          if (start && forbidden[i].on_write == (write != 0) && now >= forbidden[i].from &&
              touches(forbidden[i], addr, len)) begin
            note_error($sformatf(
                       "%s ID %0d at 0x%0h len %0d starts %0d cycles after 0x%0h to 0x%0h was closed",
                       write != 0 ? "AW" : "AR",
                       id,
                       addr,
                       len,
                       now - forbidden[i].from,
                       forbidden[i].low,
                       forbidden[i].high
                       ));
          end
        end
      end
    end
    ar_waiting = rst_ni && axi_req_i.ar_valid && !axi_rsp_i.ar_ready;
    aw_waiting = rst_ni && axi_req_i.aw_valid && !axi_rsp_i.aw_ready;
  end
  /* verilator lint_on BLKSEQ */

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking

  // handshakes hold
  assert property (disable iff (!rst_ni)
      axi_req_i.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_i.aw_valid && $stable(
      axi_req_i.aw
  ))
  else note_error("AW dropped or changed before AWREADY");
  assert property (disable iff (!rst_ni)
      axi_req_i.w_valid && !axi_rsp_i.w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ))
  else note_error("W dropped or changed before WREADY");
  assert property (disable iff (!rst_ni)
      axi_req_i.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_i.ar_valid && $stable(
      axi_req_i.ar
  ))
  else note_error("AR dropped or changed before ARREADY");
  assert property (disable iff (!rst_ni)
      axi_rsp_i.r_valid && !axi_req_i.r_ready |=> axi_rsp_i.r_valid && $stable(
      axi_rsp_i.r
  ))
  else note_error("memory model dropped R before RREADY");
  assert property (disable iff (!rst_ni)
      axi_rsp_i.b_valid && !axi_req_i.b_ready |=> axi_rsp_i.b_valid && $stable(
      axi_rsp_i.b
  ))
  else note_error("memory model dropped B before BREADY");

  // burst shape
  assert property (disable iff (!rst_ni)
      axi_req_i.aw_valid |-> axi_req_i.aw.burst == AxiBurstIncr && axi_req_i.aw.size == AxiSize64)
  else note_error($sformatf("AW burst %0d size %0d", axi_req_i.aw.burst, axi_req_i.aw.size));
  assert property (disable iff (!rst_ni)
      axi_req_i.ar_valid |-> axi_req_i.ar.burst == AxiBurstIncr && axi_req_i.ar.size == AxiSize64)
  else note_error($sformatf("AR burst %0d size %0d", axi_req_i.ar.burst, axi_req_i.ar.size));
  assert property (disable iff (!rst_ni)
      axi_req_i.aw_valid |-> int'(axi_req_i.aw.len) < AxiMaxBurstBeats && axi_req_i.aw.addr[2:0] == '0)
  else note_error($sformatf("AW len %0d addr 0x%0h", axi_req_i.aw.len, axi_req_i.aw.addr));
  assert property (disable iff (!rst_ni)
      axi_req_i.ar_valid |-> int'(axi_req_i.ar.len) < AxiMaxBurstBeats && axi_req_i.ar.addr[2:0] == '0)
  else note_error($sformatf("AR len %0d addr 0x%0h", axi_req_i.ar.len, axi_req_i.ar.addr));
  assert property (disable iff (!rst_ni) axi_req_i.aw_valid |-> !crosses_4k(
      64'(axi_req_i.aw.addr), axi_req_i.aw.len
  ))
  else note_error($sformatf("AW crosses 4 KB at 0x%0h", axi_req_i.aw.addr));
  assert property (disable iff (!rst_ni) axi_req_i.ar_valid |-> !crosses_4k(
      64'(axi_req_i.ar.addr), axi_req_i.ar.len
  ))
  else note_error($sformatf("AR crosses 4 KB at 0x%0h", axi_req_i.ar.addr));

  // fixed attributes
  assert property (disable iff (!rst_ni)
      axi_req_i.aw_valid |-> axi_req_i.aw.lock == '0 && axi_req_i.aw.cache == '0 &&
      axi_req_i.aw.qos == '0 && axi_req_i.aw.prot == AxiProtData)
  else note_error("AW lock, cache, qos or prot not as specified");
  assert property (disable iff (!rst_ni)
      axi_req_i.ar_valid |-> axi_req_i.ar.lock == '0 && axi_req_i.ar.cache == '0 &&
      axi_req_i.ar.qos == '0 && axi_req_i.ar.prot == AxiProtData)
  else note_error("AR lock, cache, qos or prot not as specified");

  // write data order and WLAST
  assert property (disable iff (!rst_ni)
      w_fire |-> w_has_addr && axi_req_i.w.last == (write_beat == w_len))
  else
    note_error($sformatf("WLAST %0d on beat %0d of len %0d", axi_req_i.w.last, write_beat, w_len));
  assert property (disable iff (!rst_ni) int'(write_count) < WriteFifoLen)
  else note_error("more than 63 write bursts wait for data");

  // responses always taken
  assert property (disable iff (!rst_ni) axi_req_i.r_ready && axi_req_i.b_ready)
  else note_error("RREADY or BREADY low out of reset");

  // outstanding limit
  for (genvar i = 0; i < NumIds; i++) begin : gen_id
    assert property (disable iff (!rst_ni) int'(reads_open[i]) <= AxiMaxOutstanding)
    else note_error($sformatf("%0d reads outstanding on ID %0d", reads_open[i], i));
    assert property (disable iff (!rst_ni) int'(writes_open[i]) <= AxiMaxOutstanding)
    else note_error($sformatf("%0d writes outstanding on ID %0d", writes_open[i], i));
  end

  // partition windows
  assert property (disable iff (!rst_ni) aw_fire |-> in_window(
      axi_req_i.aw.id, 64'(axi_req_i.aw.addr), axi_req_i.aw.len
  ))
  else
    note_error($sformatf(
               "write ID %0d at 0x%0h len %0d outside the committed window",
               axi_req_i.aw.id,
               axi_req_i.aw.addr,
               axi_req_i.aw.len
               ));
  assert property (disable iff (!rst_ni) axi_req_i.ar_valid && axi_rsp_i.ar_ready |-> in_window(
      axi_req_i.ar.id, 64'(axi_req_i.ar.addr), axi_req_i.ar.len
  ))
  else
    note_error($sformatf(
               "read ID %0d at 0x%0h len %0d outside the committed window",
               axi_req_i.ar.id,
               axi_req_i.ar.addr,
               axi_req_i.ar.len
               ));

  // known values out of reset
  assert property (disable iff (!rst_ni) !$isunknown(irq_i))
  else note_error("irq_o unknown");
  assert property (disable iff (!rst_ni) !$isunknown(
      {
        axi_req_i.aw_valid,
        axi_req_i.w_valid,
        axi_req_i.ar_valid,
        axi_req_i.r_ready,
        axi_req_i.b_ready
      }
  ))
  else note_error("AXI valid or ready unknown");
  assert property (disable iff (!rst_ni) apb_req_i.psel && apb_req_i.penable |-> !$isunknown(
      {apb_rsp_i.pready, apb_rsp_i.pslverr}
  ))
  else note_error("PREADY or PSLVERR unknown");

  // quiet in reset
  assert property (!rst_ni |-> !axi_req_i.aw_valid && !axi_req_i.w_valid && !axi_req_i.ar_valid)
  else note_error("AXI VALID asserted while rst_ni is low");

  // The clocked check above misses the part of the cycle after an
  // asynchronous assertion, so the outputs are also sampled just after it.
  always @(negedge rst_ni) begin
    #1;
    if (!rst_ni && (axi_req_i.aw_valid || axi_req_i.w_valid || axi_req_i.ar_valid)) begin
      note_error("AXI VALID still asserted 1 ns after rst_ni fell");
    end
  end
`endif

endmodule
