// AXI4 memory model with random latency, backpressure, error injection and
// held response channels.
module ovf_tb_axi_mem
  import ovf_bus_pkg::*;
#(
    parameter type axi_req_t = ovf_axi_req_t,
    parameter type axi_rsp_t = ovf_axi_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);

  // The model keeps its queues with blocking updates on the clock edge, and
  // uses parts of its IDs and addresses only.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned NumIds = 16;

  typedef struct {
    int unsigned     id;
    logic [63:0]     addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned ready;  // first cycle the response may start
    logic [1:0]      resp;
  } burst_t;

  typedef struct {
    logic [63:0] low;
    logic [63:0] high;
    bit          on_read;
    bit          on_write;
    logic [1:0]  resp;
  } error_range_t;

  // SETTINGS
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned stall_percent;
  bit          aw_waits_for_w;  // hold AWREADY until WVALID, as a subordinate may
  longint unsigned r_held_until;  // RVALID stays low before this cycle
  longint unsigned b_held_until;  // BVALID stays low before this cycle
  longint unsigned r_id_held_until[NumIds];  // the same for the bursts of one ID
  longint unsigned b_id_held_until[NumIds];
  longint unsigned rng;
  error_range_t error_ranges[$];

  // STATE
  logic [63:0] mem[logic [60:0]];  // 8-byte words by word index
  burst_t read_queue[NumIds][$];
  burst_t write_queue[$];  // accepted AW in order, waiting for W
  burst_t resp_queue[NumIds][$];  // bursts waiting for B
  longint unsigned now;
  int unsigned r_id;
  int unsigned b_id;
  int errors;
  string last_error;
  longint unsigned reads_done;
  longint unsigned writes_done;

  axi_rsp_t rsp_q;

  assign rsp_o = rsp_q;

  initial begin
    latency_min = 0;
    latency_max = 0;
    stall_percent = 0;
    aw_waits_for_w = 1'b0;
    r_held_until = 0;
    b_held_until = 0;
    foreach (r_id_held_until[i]) r_id_held_until[i] = 0;
    foreach (b_id_held_until[i]) b_id_held_until[i] = 0;
    rng = 64'h9e37_79b9_7f4a_7c15;
    now = 0;
    errors = 0;
    reads_done = 0;
    writes_done = 0;
  end

  `include "ovf_tb_axi_draw.svh"

  // ERRORS AND CONTENTS
  task automatic add_error(input logic [63:0] low, input logic [63:0] high, input bit on_read,
                           input bit on_write, input logic [1:0] resp);
    error_range_t range;
    range.low = low;
    range.high = high;
    range.on_read = on_read;
    range.on_write = on_write;
    range.resp = resp;
    error_ranges.push_back(range);
  endtask

  task automatic write_word(input logic [63:0] addr, input logic [63:0] data);
    mem[addr[63:3]] = data;
  endtask

  function automatic logic [63:0] read_word(input logic [63:0] addr);
    if (mem.exists(addr[63:3])) return mem[addr[63:3]];
    return '0;
  endfunction

  function automatic logic [1:0] injected(input logic [63:0] addr, input int unsigned len,
                                          input bit is_write);
    logic [63:0] last_byte;
    last_byte = addr + 64'(len + 1) * 64'(AxiBeatBytes) - 64'd1;
    foreach (error_ranges[i]) begin
      if ((is_write ? error_ranges[i].on_write : error_ranges[i].on_read) &&
          addr <= error_ranges[i].high && last_byte >= error_ranges[i].low) begin
        return error_ranges[i].resp;
      end
    end
    return AxiRespOkay;
  endfunction

  // HOLDS
  // RVALID or BVALID stays low for the given cycles from the next one; a
  // beat already offered is still taken. A hold of 0 cycles ends a hold.
  // The channels test a hold after their stall draw, so that a run without
  // holds draws the same random stream as before.
  task automatic hold(input bit on_write, input longint unsigned cycles);
    if (on_write) b_held_until = now + cycles + 1;
    else r_held_until = now + cycles + 1;
  endtask

  function automatic bit held(input bit on_write);
    return now < (on_write ? b_held_until : r_held_until);
  endfunction

  // A hold of one ID takes its bursts out of the choice and leaves the other
  // IDs to the same draws as before.
  task automatic hold_id(input bit on_write, input int unsigned id, input longint unsigned cycles);
    if (on_write) b_id_held_until[id] = now + cycles + 1;
    else r_id_held_until[id] = now + cycles + 1;
  endtask

  function automatic bit id_held(input bit on_write, input int unsigned id);
    return now < (on_write ? b_id_held_until[id] : r_id_held_until[id]);
  endfunction

  // CHANNELS
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (read_queue[i]) read_queue[i].delete();
      foreach (resp_queue[i]) resp_queue[i].delete();
      write_queue.delete();
      rsp_q <= '0;
      // Address channels are offered straight out of reset.
      rsp_q.ar_ready <= 1'b1;
      rsp_q.aw_ready <= 1'b1;
    end else begin
      burst_t             burst;
      int unsigned        candidates[$];
      logic        [63:0] data;

      now++;

      // address handshakes
      if (req_i.ar_valid && rsp_q.ar_ready) begin
        burst.id    = int'(req_i.ar.id);
        burst.addr  = 64'(req_i.ar.addr);
        burst.len   = int'(req_i.ar.len);
        burst.beat  = 0;
        burst.ready = now + 64'(latency());
        burst.resp  = injected(burst.addr, burst.len, 1'b0);
        read_queue[burst.id].push_back(burst);
      end
      if (req_i.aw_valid && rsp_q.aw_ready) begin
        burst.id    = int'(req_i.aw.id);
        burst.addr  = 64'(req_i.aw.addr);
        burst.len   = int'(req_i.aw.len);
        burst.beat  = 0;
        burst.ready = now + 64'(latency());
        burst.resp  = injected(burst.addr, burst.len, 1'b1);
        write_queue.push_back(burst);
      end

      // write data
      if (req_i.w_valid && rsp_q.w_ready) begin
        if (write_queue.size() == 0) begin
          note_error("W beat accepted without a write address");
        end else begin
          burst = write_queue[0];
          if (burst.resp == AxiRespOkay) begin
            logic [63:0] addr;
            addr = burst.addr + 64'(burst.beat * AxiBeatBytes);
            data = read_word(addr);
            for (int b = 0; b < AxiStrbWidth; b++) begin
              if (req_i.w.strb[b]) data[8*b+:8] = req_i.w.data[8*b+:8];
            end
            write_word(addr, data);
          end
          if (burst.beat == burst.len) begin
            if (burst.ready <= now) burst.ready = now + 1;
            resp_queue[burst.id].push_back(burst);
            void'(write_queue.pop_front());
          end else begin
            write_queue[0].beat = burst.beat + 1;
          end
        end
      end

      // responses taken
      if (rsp_q.r_valid && req_i.r_ready) begin
        burst = read_queue[r_id][0];
        if (burst.beat == burst.len) begin
          void'(read_queue[r_id].pop_front());
          reads_done++;
        end else begin
          read_queue[r_id][0].beat = burst.beat + 1;
        end
      end
      if (rsp_q.b_valid && req_i.b_ready) begin
        void'(resp_queue[b_id].pop_front());
        writes_done++;
      end

      // ready lines
      rsp_q.ar_ready <= !stall();
      rsp_q.aw_ready <= !stall() && (!aw_waits_for_w || req_i.w_valid);
      rsp_q.w_ready  <= write_queue.size() != 0 && !stall();

      // read data, bursts of different IDs interleave beat by beat
      if (!(rsp_q.r_valid && !req_i.r_ready)) begin
        candidates.delete();
        for (int i = 0; i < NumIds; i++) begin
          if (read_queue[i].size() != 0 && read_queue[i][0].ready <= now && !id_held(1'b0, i)) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() == 0 || stall() || held(1'b0)) begin
          rsp_q.r_valid <= 1'b0;
        end else begin
          r_id  = candidates[draw()%candidates.size()];
          burst = read_queue[r_id][0];
          rsp_q.r_valid <= 1'b1;
          rsp_q.r.id    <= $bits(rsp_q.r.id)'(r_id);
          rsp_q.r.data  <= read_word(burst.addr + 64'(burst.beat * AxiBeatBytes));
          rsp_q.r.resp  <= burst.resp;
          rsp_q.r.last  <= burst.beat == burst.len;
        end
      end

      // write responses
      if (!(rsp_q.b_valid && !req_i.b_ready)) begin
        candidates.delete();
        for (int i = 0; i < NumIds; i++) begin
          if (resp_queue[i].size() != 0 && resp_queue[i][0].ready <= now && !id_held(1'b1, i)) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() == 0 || stall() || held(1'b1)) begin
          rsp_q.b_valid <= 1'b0;
        end else begin
          b_id = candidates[draw()%candidates.size()];
          rsp_q.b_valid <= 1'b1;
          rsp_q.b.id    <= $bits(rsp_q.b.id)'(b_id);
          rsp_q.b.resp  <= resp_queue[b_id][0].resp;
        end
      end
    end
  end

endmodule
