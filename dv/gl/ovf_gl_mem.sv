// AXI4 memory of the gate-level harness, in order, with random latency and stalls.
`timescale 1ns / 1ps
module ovf_gl_mem #(
    parameter logic [39:0] Base  = 40'h00_1000_0000,  // window of client 0 in the scenes
    parameter int unsigned Words = 65536,
    parameter type         req_t = logic,
    parameter type         rsp_t = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  req_t req_i,   // sampled just before the rising edge
    output rsp_t rsp_o
);

  localparam int unsigned Depth = 16;
  localparam realtime OutputDelay = 1ns;

  // SETTINGS
  int unsigned     latency_min;
  int unsigned     latency_max;
  int unsigned     stall_percent;
  longint unsigned rng;

  // STATE
  bit   [63:0] mem        [Words];
  logic [39:0] read_addr  [Depth];
  logic [ 7:0] read_len   [Depth];
  logic [ 3:0] read_id    [Depth];
  longint      read_at    [Depth];
  logic [39:0] write_addr [Depth];
  logic [ 7:0] write_len  [Depth];
  logic [ 3:0] write_id   [Depth];
  logic [ 3:0] resp_id    [Depth];
  longint      resp_at    [Depth];
  int unsigned read_head;
  int unsigned read_count;
  int unsigned read_beat;
  int unsigned write_head;
  int unsigned write_count;
  int unsigned write_beat;
  int unsigned resp_head;
  int unsigned resp_count;
  longint      now;
  int          errors;
  string       last_error;

  rsp_t rsp_q;

  assign #(OutputDelay) rsp_o = rsp_q;

  initial begin
    latency_min = 0;
    latency_max = 0;
    stall_percent = 0;
    rng = 64'h9e37_79b9_7f4a_7c15;
    errors = 0;
    now = 0;
    foreach (mem[i]) mem[i] = '0;
  end

  `include "ovf_tb_axi_draw.svh"

  // CONTENTS
  function automatic bit inside_window(input logic [63:0] addr);
    return addr >= 64'(Base) && addr < 64'(Base) + 64'(Words) * 8;
  endfunction

  task automatic write_word(input logic [63:0] addr, input logic [63:0] data);
    if (inside_window(addr)) mem[(addr-64'(Base))>>3] = data;
    else note_error($sformatf("write outside the memory at 0x%010x", addr));
  endtask

  function automatic logic [63:0] read_word(input logic [63:0] addr);
    if (inside_window(addr)) return mem[(addr-64'(Base))>>3];
    note_error($sformatf("read outside the memory at 0x%010x", addr));
    return '0;
  endfunction

  // CHANNELS
  // The queues are kept with blocking updates on the clock edge, like the
  // memory of the top-level testbench.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_head = 0;
      read_count = 0;
      read_beat = 0;
      write_head = 0;
      write_count = 0;
      write_beat = 0;
      resp_head = 0;
      resp_count = 0;
      rsp_q <= '0;
    end else begin
      int unsigned slot;
      logic [63:0] addr;
      logic [63:0] data;
      logic [63:0] wdata;
      logic [ 7:0] strb;
      logic [ 4:0] controls;  // AR, AW and W valid, R and B ready
      now++;

      // Icarus misreads $isunknown of struct members of a type parameter
      controls = {req_i.ar_valid, req_i.aw_valid, req_i.w_valid, req_i.r_ready, req_i.b_ready};
      if ((^controls) === 1'bx) note_error($sformatf("unknown AXI valid or ready %b", controls));

      // address handshakes
      if (req_i.ar_valid && rsp_q.ar_ready) begin
        if ((^req_i.ar) === 1'bx) note_error("unknown AR payload");
        slot = (read_head + read_count) % Depth;
        read_addr[slot] = req_i.ar.addr;
        read_len[slot] = req_i.ar.len;
        read_id[slot] = req_i.ar.id;
        read_at[slot] = now + longint'(latency());
        read_count = read_count + 1;
      end
      if (req_i.aw_valid && rsp_q.aw_ready) begin
        if ((^req_i.aw) === 1'bx) note_error("unknown AW payload");
        slot = (write_head + write_count) % Depth;
        write_addr[slot] = req_i.aw.addr;
        write_len[slot] = req_i.aw.len;
        write_id[slot] = req_i.aw.id;
        write_count = write_count + 1;
      end

      // write data
      if (req_i.w_valid && rsp_q.w_ready) begin
        if (write_count == 0) begin
          note_error("W beat without a write address");
        end else begin
          addr = 64'(write_addr[write_head]) + 64'(write_beat * 8);
          if ((^req_i.w) === 1'bx) note_error("unknown W payload");
          data = read_word(addr);
          wdata = req_i.w.data;
          strb = req_i.w.strb;
          for (int b = 0; b < 8; b++) begin
            if (strb[b]) data[8*b+:8] = wdata[8*b+:8];
          end
          write_word(addr, data);
          if (req_i.w.last !== (write_beat == int'(write_len[write_head]))) begin
            note_error($sformatf("WLAST %b on beat %0d of %0d", req_i.w.last, write_beat,
                                 int'(write_len[write_head]) + 1));
          end
          if (write_beat == int'(write_len[write_head])) begin
            slot = (resp_head + resp_count) % Depth;
            resp_id[slot] = write_id[write_head];
            resp_at[slot] = now + longint'(latency()) + 1;
            resp_count = resp_count + 1;
            write_head = (write_head + 1) % Depth;
            write_count = write_count - 1;
            write_beat = 0;
          end else begin
            write_beat = write_beat + 1;
          end
        end
      end

      // responses taken
      if (rsp_q.r_valid && req_i.r_ready) begin
        if (read_beat == int'(read_len[read_head])) begin
          read_head = (read_head + 1) % Depth;
          read_count = read_count - 1;
          read_beat = 0;
        end else begin
          read_beat = read_beat + 1;
        end
      end
      if (rsp_q.b_valid && req_i.b_ready) begin
        resp_head = (resp_head + 1) % Depth;
        resp_count = resp_count - 1;
      end

      // ready lines
      rsp_q.ar_ready <= read_count < Depth - 1 && !stall();
      rsp_q.aw_ready <= write_count < Depth - 1 && resp_count < Depth - 1 && !stall();
      rsp_q.w_ready  <= write_count != 0 && !stall();

      // read data
      if (!(rsp_q.r_valid && !req_i.r_ready)) begin
        if (read_count == 0 || read_at[read_head] > now || stall()) begin
          rsp_q.r_valid <= 1'b0;
        end else begin
          rsp_q.r_valid <= 1'b1;
          rsp_q.r.id    <= read_id[read_head];
          rsp_q.r.data  <= read_word(64'(read_addr[read_head]) + 64'(read_beat * 8));
          rsp_q.r.resp  <= 2'b00;
          rsp_q.r.last  <= read_beat == int'(read_len[read_head]);
        end
      end

      // write responses
      if (!(rsp_q.b_valid && !req_i.b_ready)) begin
        if (resp_count == 0 || resp_at[resp_head] > now || stall()) begin
          rsp_q.b_valid <= 1'b0;
        end else begin
          rsp_q.b_valid <= 1'b1;
          rsp_q.b.id    <= resp_id[resp_head];
          rsp_q.b.resp  <= 2'b00;
        end
      end
    end
  end

endmodule
