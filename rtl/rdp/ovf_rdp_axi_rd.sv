// AXI read side: issues bursts with room reserved in the read buffer, returns beats in order.
module ovf_rdp_axi_rd
  import ovf_rdp_pkg::*, ovf_bus_pkg::*;
#(
  parameter int unsigned BufferBeats = 128,
  parameter int unsigned MaxBursts   = 16
) (
  input logic clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input logic clear_i,
  input logic abort_i,  // drop segments, buffered and arriving beats
  input logic refuse_ok_i,
  input logic issue_ok_i,
  input rdp_window_t window_i,
  input logic rd_seg_valid_i,
  input rdp_segment_t rd_seg_i,
  output logic rd_seg_ready_o,
  output logic rd_beat_valid_o,
  output rdp_read_beat_t rd_beat_o,
  input logic rd_beat_ready_i,
  output logic ar_valid_o,
  output logic [AddrWidth-1:0] ar_addr_o,
  output logic [7:0] ar_len_o,
  input logic ar_ready_i,
  input logic r_valid_i,
  input logic [63:0] r_data_i,
  input logic [1:0] r_resp_i,
  input logic r_last_i,
  output logic refuse_o,
  output logic resp_error_o,
  output logic [1:0] resp_o,
  output logic idle_o
);

  localparam int unsigned BurstWidth = $clog2(AxiMaxBurstBeats + 1);
  localparam int unsigned BufferAddrBits = $clog2(BufferBeats);
  localparam int unsigned FillWidth = $clog2(BufferBeats + 1);
  localparam int unsigned BurstCountWidth = $clog2(MaxBursts + 1);
  localparam int unsigned OutDepth = 4;  // covers the RAM read and capture stages
  localparam int unsigned OutWidth = $clog2(OutDepth + 1);
  localparam int unsigned PageBits = $clog2(AxiBoundaryBytes);
  localparam int unsigned BeatBits = $clog2(AxiBeatBytes);
  localparam int unsigned OffsetBits = PageBits - BeatBits;

  typedef logic [BufferAddrBits-1:0] pointer_t;

  // SEGMENT SPLIT
  logic                  slot_valid;
  logic [ AddrWidth-1:0] slot_addr;
  logic [ AddrWidth-1:0] slot_last;
  logic [BurstWidth-1:0] slot_beats;
  logic [           1:0] slot_kind;
  logic                  slot_ready;
  logic                  split_busy;

  ovf_rdp_axi_split #(
    .BurstWidth(BurstWidth)
  ) u_split (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear_i),
    .drop_i       (abort_i),
    .seg_valid_i  (rd_seg_valid_i),
    .seg_i        (rd_seg_i),
    .seg_ready_o  (rd_seg_ready_o),
    .burst_valid_o(slot_valid),
    .burst_addr_o (slot_addr),
    .burst_last_o (slot_last),
    .burst_beats_o(slot_beats),
    .burst_kind_o (slot_kind),
    .burst_ready_i(slot_ready),
    .busy_o       (split_busy)
  );

  // CHECK AND RESERVE
  logic                       in_window;
  logic                       fits;
  logic                       ar_free;
  logic                       ar_load;
  logic [      FillWidth-1:0] pending_q;  // beats of issued bursts still to arrive
  logic [      FillWidth-1:0] stored_q;  // beats in the buffer RAM
  logic [BurstCountWidth-1:0] bursts_q;

  assign in_window = (slot_addr >= window_i.base) && (slot_last <= window_i.limit);
  assign fits = (FillWidth + 1)'(pending_q) + (FillWidth + 1)'(stored_q)
              + (FillWidth + 1)'(slot_beats) <= (FillWidth + 1)'(BufferBeats);
  assign ar_free = !ar_valid_o || ar_ready_i;
  assign ar_load = slot_valid && in_window && fits && (bursts_q < BurstCountWidth'(MaxBursts))
                && ar_free && issue_ok_i;
  assign refuse_o = slot_valid && !in_window && refuse_ok_i;
  assign slot_ready = ar_load || refuse_o;

  // ADDRESS REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_o <= 1'b0;
      ar_addr_o  <= '0;
      ar_len_o   <= '0;
    end else if (clear_i) begin
      ar_valid_o <= 1'b0;
    end else if (ar_free) begin
      ar_valid_o <= ar_load;
      if (ar_load) begin
        ar_addr_o <= slot_addr;
        ar_len_o  <= 8'(slot_beats - 1'b1);
      end
    end
  end

  // READ RESPONSE REGISTER
  logic        r_valid_q;
  logic [63:0] r_data_q;
  logic [ 1:0] r_resp_q;
  logic        r_last_q;
  logic        r_end;
  logic        drop;
  logic        buffer_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_resp_q  <= '0;
      r_last_q  <= 1'b0;
    end else begin
      r_valid_q <= r_valid_i;
      r_resp_q  <= r_resp_i;
      r_last_q  <= r_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    r_data_q <= r_data_i;
  end

  assign resp_error_o = r_valid_q && r_resp_q[1];
  assign resp_o = r_resp_q;
  assign r_end = r_valid_q && r_last_q;
  assign drop = abort_i || r_resp_q[1];
  assign buffer_write = r_valid_q && !drop;

  // BURST KINDS
  // The kind of each issued burst, in issue order, labels its beats.
  logic [                1:0] kind_head;
  logic                       kind_empty;
  logic                       unused_kind_full;
  logic [BurstCountWidth-1:0] unused_kind_level;

  ovf_fifo #(
    .T    (logic [1:0]),
    .Depth(MaxBursts)
  ) u_kinds (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(clear_i),
    .push_i (ar_load),
    .data_i (slot_kind),
    .pop_i  (r_end),
    .data_o (kind_head),
    .full_o (unused_kind_full),
    .empty_o(kind_empty),
    .level_o(unused_kind_level)
  );

  // OUTSTANDING COUNTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      bursts_q  <= '0;
    end else if (clear_i) begin
      pending_q <= '0;
      bursts_q  <= '0;
    end else begin
      pending_q <= pending_q + (ar_load ? FillWidth'(slot_beats) : '0) - FillWidth'(r_valid_q);
      bursts_q  <= bursts_q + BurstCountWidth'(ar_load) - BurstCountWidth'(r_end);
    end
  end

  // READ BUFFER
  pointer_t                write_ptr_q;
  pointer_t                read_ptr_q;
  logic                    buffer_read;
  logic     [OutWidth-1:0] out_used_q;  // beats read from the RAM and not yet taken
  logic     [        63:0] ram_data;
  logic     [         1:0] ram_kind;

  assign buffer_read = (stored_q != '0) && (out_used_q < OutWidth'(OutDepth)) && !abort_i;

  ovf_sram_2p #(
    .Depth(BufferBeats),
    .Width(64)
  ) u_data (
    .clk_i    (clk_i),
    .wr_en_i  (buffer_write),
    .wr_addr_i(write_ptr_q),
    .wr_data_i(r_data_q),
    .wr_mask_i('1),
    .rd_en_i  (buffer_read),
    .rd_addr_i(read_ptr_q),
    .rd_data_o(ram_data)
  );

  ovf_sram_2p #(
    .Depth(BufferBeats),
    .Width(2)
  ) u_kind (
    .clk_i    (clk_i),
    .wr_en_i  (buffer_write),
    .wr_addr_i(write_ptr_q),
    .wr_data_i(kind_head),
    .wr_mask_i('1),
    .rd_en_i  (buffer_read),
    .rd_addr_i(read_ptr_q),
    .rd_data_o(ram_kind)
  );

  // An abort drops what the RAM holds by moving the read pointer to the
  // write pointer. Beats already read out of the RAM are still offered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      stored_q    <= '0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      stored_q    <= '0;
    end else if (abort_i) begin
      read_ptr_q <= write_ptr_q;
      stored_q   <= '0;
    end else begin
      if (buffer_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (buffer_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      stored_q <= stored_q + FillWidth'(buffer_write) - FillWidth'(buffer_read);
    end
  end

  // OUTPUT STAGE
  // The RAM output goes straight into the capture register, then into a
  // small FIFO that absorbs the two-cycle read latency.
  logic                          read_valid_q;
  logic                          capture_valid_q;
  rdp_read_beat_t                capture_q;
  logic                          out_empty;
  logic                          out_pop;
  logic                          unused_out_full;
  logic           [OutWidth-1:0] unused_out_level;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q    <= 1'b0;
      capture_valid_q <= 1'b0;
    end else if (clear_i) begin
      read_valid_q    <= 1'b0;
      capture_valid_q <= 1'b0;
    end else begin
      read_valid_q    <= buffer_read;
      capture_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    capture_q.data <= ram_data;
    capture_q.kind <= ram_kind;
  end

  ovf_fifo #(
    .T    (rdp_read_beat_t),
    .Depth(OutDepth)
  ) u_out (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(clear_i),
    .push_i (capture_valid_q),
    .data_i (capture_q),
    .pop_i  (out_pop),
    .data_o (rd_beat_o),
    .full_o (unused_out_full),
    .empty_o(out_empty),
    .level_o(unused_out_level)
  );

  assign rd_beat_valid_o = !out_empty;
  assign out_pop = rd_beat_valid_o && rd_beat_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_used_q <= '0;
    end else if (clear_i) begin
      out_used_q <= '0;
    end else begin
      out_used_q <= out_used_q + OutWidth'(buffer_read) - OutWidth'(out_pop);
    end
  end

  // During an abort the beats already read out of the RAM are still offered,
  // but the side is idle without them, so that a stalled consumer cannot hold
  // up the clear that drops them.
  assign idle_o = !split_busy && !ar_valid_o && (bursts_q == '0) && (stored_q == '0)
               && ((out_used_q == '0) || abort_i);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_ar_held :
  assert property (ar_valid_o && !ar_ready_i && !clear_i |=> ar_valid_o && $stable(
      {ar_addr_o, ar_len_o}
  ));
  a_ar_len :
  assert property (ar_valid_o |-> ar_len_o < 8'(AxiMaxBurstBeats));
  a_ar_in_page :
  assert property (ar_valid_o |->
    (OffsetBits + 1)'(ar_addr_o[PageBits-1:BeatBits]) + (OffsetBits + 1)'(ar_len_o)
    < (OffsetBits + 1)'(AxiBoundaryBytes / AxiBeatBytes));
  a_ar_inside :
  assert property (ar_valid_o |->
    ar_addr_o >= window_i.base && ar_addr_o + AddrWidth'({ar_len_o, 3'b111}) <= window_i.limit);
  a_clear_quiet :
  assert property (clear_i |-> !ar_valid_o && bursts_q == '0);
  a_bursts_bound :
  assert property (bursts_q <= BurstCountWidth'(MaxBursts));
  a_reserve_bound :
  assert property ((FillWidth + 1)'(pending_q) + (FillWidth + 1)'(stored_q)
    <= (FillWidth + 1)'(BufferBeats));
  a_r_expected :
  assert property (r_valid_q |-> bursts_q != '0 && pending_q != '0 && !kind_empty);
  a_buffer_room :
  assert property (buffer_write |-> stored_q < FillWidth'(BufferBeats));
  a_out_room :
  assert property (out_used_q <= OutWidth'(OutDepth));
  a_beat_held :
  assert property (rd_beat_valid_o && !rd_beat_ready_i && !clear_i |=> rd_beat_valid_o && $stable(
      rd_beat_o
  ));

  // Beats are numbered as they enter the RAM, and leave with strictly rising
  // numbers, consecutive unless an abort dropped beats in between.
  longint unsigned seq_in_q;
  longint unsigned seq_ram_q     [BufferBeats];
  longint unsigned seq_read_q;
  longint unsigned seq_capture_q;
  longint unsigned seq_out       [          $];
  longint unsigned seq_next_q;
  logic            seq_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_in_q   <= 0;
      seq_next_q <= 0;
      seq_gap_q  <= 1'b0;
      seq_out.delete();
    end else if (clear_i) begin
      seq_gap_q <= 1'b1;
      seq_out.delete();
    end else begin
      if (buffer_write) begin
        seq_ram_q[write_ptr_q] <= seq_in_q;
        seq_in_q <= seq_in_q + 1;
      end
      if (buffer_read) begin
        seq_read_q <= seq_ram_q[read_ptr_q];
      end
      seq_capture_q <= seq_read_q;
      if (abort_i && stored_q != '0) begin
        seq_gap_q <= 1'b1;
      end
      if (capture_valid_q) begin
        seq_out.push_back(seq_capture_q);
      end
      if (out_pop) begin
        if (seq_out.size() == 0) begin
          $error("read beat left without a number");
        end else begin
          if (seq_gap_q ? seq_out[0] < seq_next_q : seq_out[0] != seq_next_q) begin
            $error("read beat %0d left out of order, expected %0d", seq_out[0], seq_next_q);
          end
          seq_next_q <= seq_out[0] + 1;
          seq_gap_q  <= 1'b0;
          void'(seq_out.pop_front());
        end
      end
    end
  end
`endif

endmodule
