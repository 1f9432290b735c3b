// Output record buffer and the AXI write side of the track manager.
module ovf_track_out
  import ovf_pkg::*;
#(
  parameter  ovf_cfg_t    Cfg        = OvfDefaultCfg,
  localparam int unsigned ClientBits = (Cfg.Clients > 1) ? $clog2(Cfg.Clients) : 1
) (
  input  logic                         clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                         rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  ovf_frame_ctx_t               frame_ctx_i     [Cfg.Clients],
  input  logic         [Cfg.Clients-1:0] start_i,
  input  logic         [Cfg.Clients-1:0] clear_i,
  // Record fill from the finish phase
  input  logic         [Cfg.Clients-1:0] reserve_i,
  input  logic                         rec_begin_i,
  input  logic        [ClientBits-1:0] rec_client_i,
  output logic                         rec_write_o,
  input  logic                         row_valid_i,
  input  logic [$clog2(OutputRows)-1:0] row_index_i,
  input  logic     [TrackRowWidth-1:0] row_data_i,
  input  logic                         rec_end_i,
  // Status
  output logic         [Cfg.Clients-1:0] room_o,
  output logic         [Cfg.Clients-1:0] idle_o,
  output logic         [Cfg.Clients-1:0] error_o,
  output logic                  [15:0] records_o       [Cfg.Clients],
  output logic         [Cfg.Clients-1:0] overflow_o,
  // AXI write port per client
  output logic         [Cfg.Clients-1:0] wr_req_valid_o,
  output ovf_wr_req_t                  wr_req_o        [Cfg.Clients],
  input  logic         [Cfg.Clients-1:0] wr_req_ready_i,
  output logic         [Cfg.Clients-1:0] wr_beat_valid_o,
  output ovf_wr_beat_t                 wr_beat_o       [Cfg.Clients],
  input  logic         [Cfg.Clients-1:0] wr_beat_ready_i,
  input  logic         [Cfg.Clients-1:0] wr_resp_valid_i,
  input  logic                         wr_resp_error_i
);

  localparam int unsigned Clients      = Cfg.Clients;
  // Four places, so that a record in flight and one reserved by a draining
  // finish still leave room for the next UPDATE within a scheduler turn gap.
  localparam int unsigned Slots        = 4;      // records buffered per client
  localparam int unsigned SlotBits     = 2;
  localparam int unsigned RowBits      = $clog2(OutputRows);
  localparam int unsigned BufferRows   = Clients * Slots * OutputRows;
  localparam int unsigned BufferBits   = $clog2(BufferRows);
  localparam int unsigned CountWidth   = $clog2(Slots + 1);
  localparam int unsigned PendWidth    = 4;      // write responses in flight
  localparam int unsigned BeatBits     = $clog2(RecordBeats);
  localparam int unsigned RecordShift  = $clog2(RecordBytes);

  // PER-CLIENT STATE
  logic [  CountWidth-1:0] used_q      [Clients];   // filling, queued or sending
  logic [  CountWidth-1:0] ready_q     [Clients];   // complete, not yet sending
  logic [    SlotBits-1:0] fill_ptr_q  [Clients];
  logic [    SlotBits-1:0] send_ptr_q  [Clients];
  logic [   AddrWidth-1:0] rec_addr_q  [Clients][Slots];
  logic [   AddrWidth-1:0] base_q      [Clients];
  logic [     SlotWidth:0] capacity_q  [Clients];
  logic [            15:0] records_q   [Clients];
  logic [   PendWidth-1:0] pending_q   [Clients];
  logic [   Clients-1:0]   overflow_q;
  logic [   Clients-1:0]   error_q;

  logic                    fill_active_q;
  logic                    fill_write_q;
  logic [  ClientBits-1:0] fill_client_q;

  // WRITER STATE
  typedef enum logic [1:0] {
    SendIdle,
    SendAddr,
    SendData
  } send_state_e;

  send_state_e             send_state_q;
  logic [ ClientBits-1:0]  send_client_q;
  logic [ ClientBits-1:0]  last_client_q;
  logic [   BeatBits-1:0]  beat_q;
  logic [    RowBits:0]    rows_read_q;
  logic [TrackRowWidth-1:0] row_q;
  logic                    row_valid_q;
  logic                    next_ready_q;    // a read result waits in the RAM output
  logic                    read_busy_q;     // the read issued last cycle returns now

  // FILL SIDE
  logic [ClientBits-1:0] begin_client;

  assign begin_client = rec_client_i;
  assign rec_write_o  = 32'(records_q[begin_client]) < 32'(capacity_q[begin_client]);

  // BUFFER
  logic                    buf_wr_en;
  logic [BufferBits-1:0]   buf_wr_addr;
  logic                    buf_rd_en;
  logic [BufferBits-1:0]   buf_rd_addr;
  logic [TrackRowWidth-1:0] buf_rd_data;

  assign buf_wr_en   = row_valid_i && fill_active_q && fill_write_q;
  assign buf_wr_addr = BufferBits'({fill_client_q, fill_ptr_q[fill_client_q], row_index_i});

  ovf_sram_2p #(
    .Depth (BufferRows),
    .Width (TrackRowWidth)
  ) u_buffer (
    .clk_i     (clk_i),
    .wr_en_i   (buf_wr_en),
    .wr_addr_i (buf_wr_addr),
    .wr_data_i (row_data_i),
    .wr_mask_i ('1),
    .rd_en_i   (buf_rd_en),
    .rd_addr_i (buf_rd_addr),
    .rd_data_o (buf_rd_data)
  );

  // CLIENT SELECTION
  // A client in the cycle of its clear is not picked, so that no record of
  // an ended frame is committed to the bus.
  logic [Clients-1:0]     has_ready;
  logic [Clients-1:0]     can_pick;
  logic [Clients-1:0]     after_last;
  logic                   pick_high_valid;
  logic [ClientBits-1:0]  pick_high;
  logic                   pick_any_valid;
  logic [ClientBits-1:0]  pick_any;
  logic [ClientBits-1:0]  pick;

  always_comb begin
    for (int c = 0; c < Clients; c++) begin
      has_ready[c]  = ready_q[c] != '0;
      can_pick[c]   = has_ready[c] && !clear_i[c];
      after_last[c] = ClientBits'(c) > last_client_q;
    end
  end

  ovf_prio_enc #(
    .Width      (Clients),
    .IndexWidth (ClientBits)
  ) u_pick_high (
    .bits_i  (can_pick),
    .mask_i  (after_last),
    .valid_o (pick_high_valid),
    .index_o (pick_high)
  );

  ovf_prio_enc #(
    .Width      (Clients),
    .IndexWidth (ClientBits)
  ) u_pick_any (
    .bits_i  (can_pick),
    .mask_i  ('1),
    .valid_o (pick_any_valid),
    .index_o (pick_any)
  );

  assign pick = pick_high_valid ? pick_high : pick_any;

  // WRITE DATA
  logic beat_take;
  logic last_beat;
  logic load_next;
  logic issue_read;

  logic row_avail;

  // A row read last cycle, or one still held, waits in the RAM output
  assign row_avail  = next_ready_q || read_busy_q;
  assign beat_take  = (send_state_q == SendData) && row_valid_q && wr_beat_ready_i[send_client_q];
  assign last_beat  = beat_take && (beat_q == BeatBits'(RecordBeats - 1));
  assign load_next  = row_avail && (!row_valid_q || (beat_take && beat_q[0]));
  assign issue_read = (send_state_q == SendData) && !row_avail
                    && (rows_read_q < (RowBits + 1)'(OutputRows));

  assign buf_rd_en   = issue_read;
  assign buf_rd_addr = BufferBits'({send_client_q, send_ptr_q[send_client_q],
                                    rows_read_q[RowBits-1:0]});

  always_comb begin
    wr_req_valid_o  = '0;
    wr_beat_valid_o = '0;
    for (int c = 0; c < Clients; c++) begin
      wr_req_o[c]  = '{
        addr:  rec_addr_q[c][send_ptr_q[c]],
        beats: 5'(RecordBeats)
      };
      wr_beat_o[c] = '{
        data: beat_q[0] ? row_q[TrackRowWidth-1:64] : row_q[63:0],
        last: beat_q == BeatBits'(RecordBeats - 1)
      };
    end
    if (send_state_q == SendAddr) begin
      wr_req_valid_o[send_client_q] = 1'b1;
    end
    if (send_state_q == SendData) begin
      wr_beat_valid_o[send_client_q] = row_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_state_q  <= SendIdle;
      send_client_q <= '0;
      last_client_q <= '0;
      beat_q        <= '0;
      rows_read_q   <= '0;
      row_q         <= '0;
      row_valid_q   <= 1'b0;
      next_ready_q  <= 1'b0;
      read_busy_q   <= 1'b0;
    end else begin
      read_busy_q <= issue_read;
      if (read_busy_q && !load_next) begin
        next_ready_q <= 1'b1;
      end

      case (send_state_q)
        SendIdle: begin
          if (pick_any_valid) begin
            send_client_q <= pick;
            last_client_q <= pick;
            send_state_q  <= SendAddr;
          end
        end

        // A clear withdraws an address the bus has not taken
        SendAddr: begin
          if (wr_req_ready_i[send_client_q]) begin
            send_state_q <= SendData;
            beat_q       <= '0;
            rows_read_q  <= '0;
            row_valid_q  <= 1'b0;
            next_ready_q <= 1'b0;
          end else if (clear_i[send_client_q]) begin
            send_state_q <= SendIdle;
          end
        end

        default: begin
          if (issue_read) begin
            rows_read_q <= rows_read_q + 1'b1;
          end
          if (beat_take) begin
            beat_q <= beat_q + 1'b1;
            if (beat_q[0]) begin
              row_valid_q <= 1'b0;
            end
          end
          if (load_next) begin
            row_q        <= buf_rd_data;
            row_valid_q  <= 1'b1;
            next_ready_q <= 1'b0;
          end
          if (last_beat) begin
            send_state_q <= SendIdle;
          end
        end
      endcase
    end
  end

  // PER-CLIENT BOOKKEEPING
  for (genvar c = 0; c < Clients; c++) begin : g_client
    logic is_begin;
    logic is_end;
    logic is_sent;
    logic is_issued;
    logic is_taken;
    logic on_bus;

    assign is_begin  = rec_begin_i && (rec_client_i == ClientBits'(c));
    assign is_end    = rec_end_i && fill_active_q && fill_write_q && (fill_client_q == ClientBits'(c));
    assign is_issued = (send_state_q == SendIdle) && pick_any_valid && (pick == ClientBits'(c));
    assign is_sent   = last_beat && (send_client_q == ClientBits'(c));
    assign is_taken  = wr_req_valid_o[c] && wr_req_ready_i[c];
    assign on_bus    = is_taken || ((send_state_q == SendData) && (send_client_q == ClientBits'(c)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        used_q[c]     <= '0;
        ready_q[c]    <= '0;
        fill_ptr_q[c] <= '0;
        send_ptr_q[c] <= '0;
        rec_addr_q[c] <= '{default: '0};
        base_q[c]     <= '0;
        capacity_q[c] <= '0;
        records_q[c]  <= '0;
        pending_q[c]  <= '0;
        overflow_q[c] <= 1'b0;
        error_q[c]    <= 1'b0;
      end else begin
        // Record counting and the slot of a written record
        if (is_begin) begin
          records_q[c] <= records_q[c] + 1'b1;
          if (rec_write_o) begin
            used_q[c] <= used_q[c] + 1'b1;
            rec_addr_q[c][fill_ptr_q[c]] <= base_q[c] + (AddrWidth'(records_q[c]) << RecordShift);
          end else begin
            overflow_q[c] <= 1'b1;
          end
        end
        if (is_end) begin
          fill_ptr_q[c] <= fill_ptr_q[c] + 1'b1;
          ready_q[c]    <= ready_q[c] + 1'b1;
        end
        if (is_issued) begin
          ready_q[c] <= ready_q[c] - 1'b1 + CountWidth'(is_end);
        end
        if (is_sent) begin
          send_ptr_q[c] <= send_ptr_q[c] + 1'b1;
          used_q[c]     <= used_q[c] - 1'b1 + CountWidth'(is_begin && rec_write_o);
        end

        // Write responses
        case ({is_taken, wr_resp_valid_i[c]})
          2'b10:   pending_q[c] <= pending_q[c] + 1'b1;
          2'b01:   pending_q[c] <= pending_q[c] - 1'b1;
          default: ;
        endcase
        if (wr_resp_valid_i[c] && wr_resp_error_i) begin
          error_q[c] <= 1'b1;
        end

        if (start_i[c]) begin
          base_q[c]     <= frame_ctx_i[c].desc.out_addr;
          capacity_q[c] <= frame_ctx_i[c].desc.out_capacity;
          records_q[c]  <= '0;
          overflow_q[c] <= 1'b0;
          error_q[c]    <= 1'b0;
        end

        // A clear drops every record whose address the bus has not taken
        if (clear_i[c]) begin
          ready_q[c]    <= '0;
          used_q[c]     <= CountWidth'(on_bus && !is_sent);
          fill_ptr_q[c] <= send_ptr_q[c] + SlotBits'(on_bus && !is_sent);
          if (is_sent) begin
            send_ptr_q[c] <= send_ptr_q[c] + 1'b1;
            fill_ptr_q[c] <= send_ptr_q[c] + 1'b1;
          end
        end
      end
    end

    // A finish that has not begun its record yet holds a place
    assign room_o[c]     = 32'(used_q[c]) + 32'(reserve_i[c]) < Slots;
    assign idle_o[c]     = (used_q[c] == '0) && (pending_q[c] == '0);
    assign error_o[c]    = error_q[c];
    assign records_o[c]  = records_q[c];
    assign overflow_o[c] = overflow_q[c];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= 1'b0;
      fill_write_q  <= 1'b0;
      fill_client_q <= '0;
    end else begin
      // A clear of the filling client drops the rest of its record
      if (rec_begin_i) begin
        fill_active_q <= rec_write_o;
        fill_write_q  <= rec_write_o;
        fill_client_q <= rec_client_i;
      end else if (clear_i[fill_client_q]) begin
        fill_write_q <= 1'b0;
      end
      if (rec_end_i) begin
        fill_active_q <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [AddrWidth-1:0] send_addr;

  assign send_addr = wr_req_o[send_client_q].addr;

  a_begin_with_room: assert property (rec_begin_i && rec_write_o
                                     |-> used_q[rec_client_i] < CountWidth'(Slots));
  a_one_record_filling: assert property (rec_begin_i |-> !fill_active_q);
  a_rows_while_filling: assert property (row_valid_i |-> fill_active_q);
  a_addr_held: assert property (send_state_q == SendAddr && !wr_req_ready_i[send_client_q]
                                && !clear_i[send_client_q]
                                |=> send_state_q == SendAddr && $stable(send_client_q)
                                    && wr_req_valid_o[send_client_q]
                                    && $stable(send_addr));
  a_addr_withdrawn: assert property (send_state_q == SendAddr && !wr_req_ready_i[send_client_q]
                                     && clear_i[send_client_q] |=> send_state_q == SendIdle);
  a_no_pick_at_clear: assert property (send_state_q == SendIdle && pick_any_valid |-> !clear_i[pick]);
  a_data_held: assert property (wr_beat_valid_o[send_client_q] && !wr_beat_ready_i[send_client_q]
                                |=> wr_beat_valid_o[send_client_q] && $stable(beat_q)
                                    && $stable(row_q) && $stable(send_client_q));
  for (genvar c = 0; c < Clients; c++) begin : g_assert
    a_no_resp_underflow: assert property (wr_resp_valid_i[c] |-> pending_q[c] != '0);
    a_used_bound: assert property (used_q[c] <= CountWidth'(Slots) && ready_q[c] <= used_q[c]);
    a_record_in_4k: assert property (wr_req_valid_o[c] |->
      wr_req_o[c].addr[RecordShift-1:0] == '0);
  end
`endif

endmodule
