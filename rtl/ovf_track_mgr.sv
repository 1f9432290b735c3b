// Track memory, its port, partition masks and slot valid bits.
module ovf_track_mgr
  import ovf_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                         clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                         rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  ovf_frame_ctx_t               frame_ctx_i     [Cfg.Clients],
  input  ovf_partition_t               partition_i     [Cfg.Clients],
  input  logic                         commit_clear_i,
  // Only the slot ranges of a commit matter here
  /* verilator lint_off UNUSEDSIGNAL */
  input  ovf_partition_t               commit_old_i,
  input  ovf_partition_t               commit_new_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic         [Cfg.Clients-1:0] client_clear_i,
  input  logic                         eng_valid_i,
  input  ovf_trk_req_t                 eng_req_i,
  output logic                         eng_ready_o,
  output logic                         eng_rvalid_o,
  input  logic                         gate_valid_i,
  input  ovf_trk_req_t                 gate_req_i,
  output logic                         gate_ready_o,
  output logic                         gate_rvalid_o,
  output logic     [TrackRowWidth-1:0] rdata_o,
  output logic         [Cfg.Clients-1:0] chk_fault_o,
  input  logic                         fin_valid_i,
  input  ovf_finish_req_t              fin_req_i,
  output logic                         fin_done_o,
  output ovf_finish_rsp_t              fin_rsp_o,
  output logic                         fin_drain_o,
  output logic          [Cfg.Tracks-1:0] slot_valid_o,
  output logic         [Cfg.Clients-1:0] free_valid_o,
  output logic         [SlotWidth-1:0] free_slot_o     [Cfg.Clients],
  input  logic         [Cfg.Clients-1:0] out_start_i,
  output logic         [Cfg.Clients-1:0] out_room_o,
  output logic         [Cfg.Clients-1:0] out_idle_o,
  output logic         [Cfg.Clients-1:0] out_error_o,
  output logic                  [15:0] out_records_o   [Cfg.Clients],
  output logic         [Cfg.Clients-1:0] out_overflow_o,
  output logic                  [15:0] npd_deleted_o   [Cfg.Clients],
  output logic                  [15:0] below_rmin_o    [Cfg.Clients],
  output logic                  [15:0] births_o        [Cfg.Clients],
  output logic         [Cfg.Clients-1:0] wr_req_valid_o,
  output ovf_wr_req_t                  wr_req_o        [Cfg.Clients],
  input  logic         [Cfg.Clients-1:0] wr_req_ready_i,
  output logic         [Cfg.Clients-1:0] wr_beat_valid_o,
  output ovf_wr_beat_t                 wr_beat_o       [Cfg.Clients],
  input  logic         [Cfg.Clients-1:0] wr_beat_ready_i,
  input  logic         [Cfg.Clients-1:0] wr_resp_valid_i,
  input  logic                         wr_resp_error_i
);

  localparam int unsigned Clients        = Cfg.Clients;
  localparam int unsigned Tracks         = Cfg.Tracks;
  localparam int unsigned SlotsPerClient = Tracks / Clients;
  localparam int unsigned Rows           = Tracks * RowsPerSlot;
  localparam int unsigned RowBits        = $clog2(Rows);
  localparam int unsigned ClientBits     = (Clients > 1) ? $clog2(Clients) : 1;
  localparam int unsigned SlotBits       = (Tracks > 1) ? $clog2(Tracks) : 1;
  localparam int unsigned WordWidth      = 32;

  // SLOT RANGES
  // Shifts only, to keep adders off the slot-wide masks
  function automatic logic [Tracks-1:0] range_mask(logic [SlotWidth-1:0] first,
                                                   logic [SlotWidth-1:0] last);
    logic [Tracks-1:0] from_first;
    logic [Tracks-1:0] to_last;
    from_first = {Tracks{1'b1}} << first;
    if (32'(last) >= Tracks - 1) begin
      to_last = '1;
    end else begin
      to_last = {Tracks{1'b1}} >> (SlotWidth'(Tracks - 1) - last);
    end
    return from_first & to_last;
  endfunction

  // FINISH PHASE
  logic                   fin_accept;
  logic                   fin_busy;
  logic                   fin_all_rows;  // the birth rows are still being written
  logic [ClientWidth-1:0] fin_client;
  logic [SlotWidth-1:0]   fin_slot;
  logic                   fin_delete;

  // PORT ARBITRATION
  // Engine first, gate second, the finish phase in the cycles left over.
  // Once the engine has its done, the finish drains beside the next step,
  // so an access to the rows that the finish still writes or copies waits.
  logic         own_valid;
  ovf_trk_req_t own_req;
  logic         own_ready;
  logic         grant_eng;
  logic         grant_gate;
  logic         grant_own;
  ovf_trk_req_t grant_req;
  logic         eng_block;
  logic         gate_block;

  function automatic logic rows_pending(logic [ClientWidth-1:0] client,
                                        logic [SlotWidth-1:0] slot, logic [RowWidth-1:0] row);
    return fin_busy && client == fin_client && slot == fin_slot
        && (fin_all_rows || 32'(row) < OutputRows);
  endfunction

  assign eng_block  = rows_pending(eng_req_i.client, eng_req_i.slot, eng_req_i.row);
  assign gate_block = rows_pending(gate_req_i.client, gate_req_i.slot, gate_req_i.row);

  assign grant_eng  = eng_valid_i && !eng_block;
  assign grant_gate = gate_valid_i && !gate_block && !eng_valid_i;
  assign grant_own  = own_valid && !grant_eng && !grant_gate;

  assign eng_ready_o  = !eng_block;
  assign gate_ready_o = !eng_valid_i && !gate_block;
  assign own_ready    = !grant_eng && !grant_gate;

  always_comb begin
    if (grant_eng) begin
      grant_req = eng_req_i;
    end else if (grant_gate) begin
      grant_req = gate_req_i;
    end else begin
      grant_req = own_req;
    end
  end

  // PARTITION CHECK
  // Every access is checked before it reaches the memory. The check is made
  // here against the guard's registered partitions, the same rule as the
  // guard applies to AXI accesses, so the request does not leave the unit
  // and come back within the cycle. Refusals are reported a cycle later.
  // Each source is checked on its own, beside the arbitration, and the grant
  // only picks a result. The requests arrive late in the cycle, and the macro
  // enable has no time left for a check behind the grant multiplexer.
  logic                   chk_valid;
  logic                   chk_ok;
  logic                   eng_ok;
  logic                   gate_ok;
  logic                   own_ok;
  logic [Clients-1:0]     chk_fault_q;

  // Compares per client, then the client picks one
  function automatic logic in_partition(logic [ClientWidth-1:0] client,
                                         logic [SlotWidth-1:0] slot);
    logic allowed;
    allowed = 1'b0;
    for (int c = 0; c < Clients; c++) begin
      if (32'(client) == c) begin
        allowed = (slot >= partition_i[c].first) && (slot <= partition_i[c].last);
      end
    end
    return allowed;
  endfunction

  assign eng_ok  = in_partition(eng_req_i.client, eng_req_i.slot);
  assign gate_ok = in_partition(gate_req_i.client, gate_req_i.slot);
  assign own_ok  = in_partition(own_req.client, own_req.slot);

  assign chk_valid = grant_eng || grant_gate || grant_own;

  always_comb begin
    if (grant_eng) begin
      chk_ok = eng_ok;
    end else if (grant_gate) begin
      chk_ok = gate_ok;
    end else begin
      chk_ok = own_ok;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_fault_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Clients; c++) begin
        chk_fault_q[c] <= chk_valid && !chk_ok && 32'(grant_req.client) == c;
      end
    end
  end

  assign chk_fault_o = chk_fault_q;

  // TRACK MEMORY
  // A read goes to the macro in the cycle of its grant. Its data is taken
  // into flops right behind the macros in the next cycle, because the macro
  // leaves only about 3 ns of the cycle after its output, and the depth mux
  // and the merge below run from those flops. The port keeps its latency of
  // two cycles. A write waits in a one-row buffer and goes to the macro in
  // the next cycle without a read, so the wide data and bit mask reach the
  // macro from flops. A read of the buffered row takes its words from the
  // buffer.
  typedef enum logic [1:0] {
    FromEngine,
    FromGate,
    FromOwn
  } source_e;

  logic                     grant_read;
  logic                     grant_write;
  logic [      RowBits-1:0] grant_addr;
  source_e                  grant_source;
  logic                     ram_req;
  logic [      RowBits-1:0] ram_addr;
  logic [TrackRowWidth-1:0] ram_rdata;
  logic                     wbuf_valid_q;
  logic [      RowBits-1:0] wbuf_addr_q;
  logic [TrackRowWidth-1:0] wbuf_data_q;
  logic [TrackRowWidth-1:0] wbuf_mask_q;
  logic [TrackRowWidth-1:0] grant_mask;
  logic                     wbuf_hit;

  assign grant_read  = chk_valid && !grant_req.write;
  assign grant_write = chk_valid && grant_req.write && chk_ok;
  assign grant_addr  = RowBits'({grant_req.slot, grant_req.row});
  assign wbuf_hit    = wbuf_valid_q && wbuf_addr_q == grant_addr;
  for (genvar w = 0; w < RowWidth; w++) begin : g_mask
    assign grant_mask[w*WordWidth+:WordWidth] = {WordWidth{grant_req.word_mask[w]}};
  end

  always_comb begin
    if (grant_eng) begin
      grant_source = FromEngine;
    end else if (grant_gate) begin
      grant_source = FromGate;
    end else begin
      grant_source = FromOwn;
    end
  end

  assign ram_req  = grant_read ? chk_ok : wbuf_valid_q;
  assign ram_addr = grant_read ? grant_addr : wbuf_addr_q;

  ovf_sram_1p #(
    .Depth  (Rows),
    .Width  (TrackRowWidth),
    .OutReg (1'b1)
  ) u_tracks (
    .clk_i   (clk_i),
    .req_i   (ram_req),
    .we_i    (!grant_read),
    .addr_i  (ram_addr),
    .wdata_i (wbuf_data_q),
    .wmask_i (wbuf_mask_q),
    .rdata_o (ram_rdata)
  );

  // Write buffer
  // The wide fields load on every granted write, refused or not, to keep the
  // partition check off the enable of about 270 flops. A refused write leaves
  // the valid bit clear, and the row it replaces went to the macro in the
  // same cycle, as no read was granted.
  logic buffer_load;

  assign buffer_load = chk_valid && grant_req.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbuf_valid_q <= 1'b0;
    end else if (!grant_read) begin
      wbuf_valid_q <= grant_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (buffer_load) begin
      wbuf_addr_q <= grant_addr;
      wbuf_data_q <= grant_req.wdata;
      wbuf_mask_q <= grant_mask;
    end
  end

  // Read pipeline
  // The write buffer cannot change in the cycle after a read grant, as that
  // grant took the port, so its words are taken for the merge one cycle late
  // and line up with the data behind the macros.
  logic                     acc_read_q;
  logic                     acc_ok_q;
  logic                     acc_hit_q;
  source_e                  acc_source_q;
  logic                     ret_valid_q;
  logic                     ret_ok_q;
  source_e                  ret_source_q;
  logic [     RowWidth-1:0] ret_fwd_q;      // words taken from the write buffer
  logic [TrackRowWidth-1:0] ret_fwd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_read_q   <= 1'b0;
      acc_ok_q     <= 1'b0;
      acc_hit_q    <= 1'b0;
      acc_source_q <= FromEngine;
      ret_valid_q  <= 1'b0;
      ret_ok_q     <= 1'b0;
      ret_source_q <= FromEngine;
      ret_fwd_q    <= '0;
    end else begin
      acc_read_q   <= grant_read;
      acc_ok_q     <= chk_ok;
      acc_hit_q    <= wbuf_hit;
      acc_source_q <= grant_source;
      ret_valid_q  <= acc_read_q;
      ret_source_q <= acc_source_q;
      if (acc_read_q) begin
        ret_ok_q <= acc_ok_q;
        for (int w = 0; w < RowWidth; w++) begin
          ret_fwd_q[w] <= acc_hit_q && wbuf_mask_q[w*WordWidth];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_read_q) begin
      ret_fwd_data_q <= wbuf_data_q;
    end
  end

  // A refused read returns zeros
  for (genvar w = 0; w < RowWidth; w++) begin : g_merge
    logic [WordWidth-1:0] word;

    assign word = ret_fwd_q[w] ? ret_fwd_data_q[w*WordWidth+:WordWidth]
                               : ram_rdata[w*WordWidth+:WordWidth];
    assign rdata_o[w*WordWidth+:WordWidth] = ret_ok_q ? word : '0;
  end

  assign eng_rvalid_o  = ret_valid_q && (ret_source_q == FromEngine);
  assign gate_rvalid_o = ret_valid_q && (ret_source_q == FromGate);

  logic own_rvalid;

  assign own_rvalid = ret_valid_q && (ret_source_q == FromOwn);


  // PARTITION MASKS
  // A client's mask changes only at a commit of its partition. The commit
  // names the old and new ranges, and the old range finds the client.
  logic [SlotWidth-1:0] range_first_q [Clients];
  logic [SlotWidth-1:0] range_last_q  [Clients];
  logic [Tracks-1:0]    part_mask_q   [Clients];
  logic [Clients-1:0]   commit_hit;
  logic [Tracks-1:0]    commit_mask;

  assign commit_mask = range_mask(commit_new_i.first, commit_new_i.last);

  always_comb begin
    for (int c = 0; c < Clients; c++) begin
      commit_hit[c] = commit_clear_i && range_first_q[c] == commit_old_i.first
                   && range_last_q[c] == commit_old_i.last;
    end
  end

  // Reset ranges are those of the partition guard
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Clients; c++) begin
        range_first_q[c] <= SlotWidth'(c * SlotsPerClient);
        range_last_q[c]  <= SlotWidth'((c + 1) * SlotsPerClient - 1);
        part_mask_q[c]   <= range_mask(SlotWidth'(c * SlotsPerClient),
                                       SlotWidth'((c + 1) * SlotsPerClient - 1));
      end
    end else begin
      for (int c = 0; c < Clients; c++) begin
        if (commit_hit[c]) begin
          range_first_q[c] <= commit_new_i.first;
          range_last_q[c]  <= commit_new_i.last;
          part_mask_q[c]   <= commit_mask;
        end
      end
    end
  end

  // SLOT VALID BITS
  // Births and deletions go through one slot decoder
  logic [Tracks-1:0]   valid_q;
  logic [Tracks-1:0]   clear_mask;
  logic [SlotBits-1:0] flag_slot;
  logic [Tracks-1:0]   flag_onehot;
  logic                birth_set;
  logic                delete_clear;

  assign flag_slot    = fin_busy ? fin_slot[SlotBits-1:0] : fin_req_i.slot[SlotBits-1:0];
  assign flag_onehot  = Tracks'(1) << flag_slot;
  assign birth_set    = fin_accept && fin_req_i.birth;
  assign delete_clear = fin_delete;

  always_comb begin
    clear_mask = '0;
    if (commit_clear_i) begin
      clear_mask = commit_mask;
    end
    for (int c = 0; c < Clients; c++) begin
      if (client_clear_i[c] || commit_hit[c]) begin
        clear_mask |= part_mask_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      if (birth_set) begin
        valid_q <= (valid_q | flag_onehot) & ~clear_mask;
      end else if (delete_clear) begin
        valid_q <= valid_q & ~flag_onehot & ~clear_mask;
      end else begin
        valid_q <= valid_q & ~clear_mask;
      end
    end
  end

  assign slot_valid_o = valid_q;

  // FREE SLOTS
  // One encoder serves every client. A client whose valid bits or mask have
  // changed is marked and encoded again, lowest client first, so its free
  // slot follows one cycle after the change when it is the only one marked.
  // Frame control reads it only after a step has ended.
  logic [Clients-1:0]    touched;
  logic [Clients-1:0]    stale_q;
  logic                  stale_found;
  logic [ClientBits-1:0] stale_client;
  logic                  free_found;
  logic [SlotBits-1:0]   free_index;
  logic [Clients-1:0]    free_valid_q;
  logic [SlotWidth-1:0]  free_slot_q [Clients];

  always_comb begin
    for (int c = 0; c < Clients; c++) begin
      touched[c] = client_clear_i[c] || commit_hit[c]
                || (birth_set && fin_req_i.client[ClientBits-1:0] == ClientBits'(c))
                || (delete_clear && fin_client[ClientBits-1:0] == ClientBits'(c));
    end
  end

  ovf_prio_enc #(
    .Width      (Clients),
    .IndexWidth (ClientBits)
  ) u_stale_enc (
    .bits_i  (stale_q),
    .mask_i  ('1),
    .valid_o (stale_found),
    .index_o (stale_client)
  );

  ovf_prio_enc #(
    .Width      (Tracks),
    .IndexWidth (SlotBits)
  ) u_free_enc (
    .bits_i  (~valid_q),
    .mask_i  (part_mask_q[stale_client]),
    .valid_o (free_found),
    .index_o (free_index)
  );

  // Every client is encoded once after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q      <= '1;
      free_valid_q <= '0;
      free_slot_q  <= '{default: '0};
    end else begin
      stale_q <= (stale_q & ~(Clients'(stale_found) << stale_client)) | touched;
      if (stale_found) begin
        free_valid_q[stale_client] <= free_found;
        free_slot_q[stale_client]  <= SlotWidth'(free_index);
      end
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_slot_o  = free_slot_q;

  // FINISH PHASE AND OUTPUT RECORDS
  logic [Clients-1:0]            record_reserve;
  logic                          rec_begin;
  logic [ClientBits-1:0]         rec_client;
  logic                          rec_write;
  logic                          rec_row_valid;
  logic [$clog2(OutputRows)-1:0] rec_row_index;
  logic                          rec_end;
  logic [Clients-1:0]            out_idle;

  ovf_track_finish #(
    .Cfg (Cfg)
  ) u_finish (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .frame_ctx_i    (frame_ctx_i),
    .client_clear_i (client_clear_i),
    .out_start_i    (out_start_i),
    .fin_valid_i    (fin_valid_i),
    .fin_req_i      (fin_req_i),
    .fin_done_o     (fin_done_o),
    .fin_rsp_o      (fin_rsp_o),
    .accept_o       (fin_accept),
    .busy_o         (fin_busy),
    .all_rows_o     (fin_all_rows),
    .client_o       (fin_client),
    .slot_o         (fin_slot),
    .delete_o       (fin_delete),
    .own_valid_o    (own_valid),
    .own_req_o      (own_req),
    .own_ready_i    (own_ready),
    .own_rvalid_i   (own_rvalid),
    .status_i       (rdata_o[WordWidth+:WordWidth]),
    .reserve_o      (record_reserve),
    .rec_begin_o    (rec_begin),
    .rec_client_o   (rec_client),
    .rec_write_i    (rec_write),
    .row_valid_o    (rec_row_valid),
    .row_index_o    (rec_row_index),
    .rec_end_o      (rec_end),
    .npd_deleted_o  (npd_deleted_o),
    .below_rmin_o   (below_rmin_o),
    .births_o       (births_o)
  );

  assign fin_drain_o = fin_busy;

  ovf_track_out #(
    .Cfg (Cfg)
  ) u_out (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .frame_ctx_i     (frame_ctx_i),
    .start_i         (out_start_i),
    .clear_i         (client_clear_i),
    .reserve_i       (record_reserve),
    .rec_begin_i     (rec_begin),
    .rec_client_i    (rec_client),
    .rec_write_o     (rec_write),
    .row_valid_i     (rec_row_valid),
    .row_index_i     (rec_row_index),
    .row_data_i      (rdata_o),
    .rec_end_i       (rec_end),
    .room_o          (out_room_o),
    .idle_o          (out_idle),
    .error_o         (out_error_o),
    .records_o       (out_records_o),
    .overflow_o      (out_overflow_o),
    .wr_req_valid_o  (wr_req_valid_o),
    .wr_req_o        (wr_req_o),
    .wr_req_ready_i  (wr_req_ready_i),
    .wr_beat_valid_o (wr_beat_valid_o),
    .wr_beat_o       (wr_beat_o),
    .wr_beat_ready_i (wr_beat_ready_i),
    .wr_resp_valid_i (wr_resp_valid_i),
    .wr_resp_error_i (wr_resp_error_i)
  );

  // A client is not idle until its finish has drained
  for (genvar c = 0; c < Clients; c++) begin : g_idle
    assign out_idle_o[c] = out_idle[c] && !(fin_busy && fin_client[ClientBits-1:0] == ClientBits'(c));
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Requests held until taken
  a_gate_held: assert property (gate_valid_i && !gate_ready_o
                                |=> gate_valid_i && $stable(gate_req_i));

  logic [ClientBits-1:0] req_client;
  logic [SlotBits-1:0]   req_slot;
  logic [ClientBits-1:0] grant_client;
  logic [SlotBits-1:0]   grant_slot;

  assign req_client   = fin_req_i.client[ClientBits-1:0];
  assign req_slot     = fin_req_i.slot[SlotBits-1:0];
  assign grant_client = grant_req.client[ClientBits-1:0];
  assign grant_slot   = grant_req.slot[SlotBits-1:0];

  a_birth_into_free: assert property (fin_accept && fin_req_i.birth |-> !valid_q[req_slot]);
  a_update_of_valid: assert property (fin_accept && !fin_req_i.birth |-> valid_q[req_slot]);
  a_birth_in_partition: assert property (fin_accept && fin_req_i.birth
                                         |-> part_mask_q[req_client][req_slot]);
  a_one_port_grant: assert property ($onehot0({grant_eng, grant_gate, grant_own}));

  // Granted accesses lie inside the partition of their client
  a_granted_inside: assert property (chk_valid && chk_ok |-> 32'(grant_req.client) < Clients
    && grant_req.slot >= partition_i[grant_client].first
    && grant_req.slot <= partition_i[grant_client].last);

  // No track write lands outside the partition of its client
  a_write_in_partition: assert property (grant_write
                                         |-> part_mask_q[grant_client][grant_slot]);

  // Held masks agree with the partitions outside the cycle of a commit
  a_commit_one_client: assert property (commit_clear_i |-> $onehot(commit_hit));
  for (genvar c = 0; c < Clients; c++) begin : g_mask_check
    a_mask_follows_partition: assert property (!commit_clear_i |->
      part_mask_q[c] == range_mask(partition_i[c].first, partition_i[c].last));
  end

  // A client that is not marked holds the lowest free slot of its range
  for (genvar c = 0; c < Clients; c++) begin : g_free_check
    logic [Tracks-1:0] free_bits;
    logic [Tracks-1:0] below_slot;

    assign free_bits  = ~valid_q & part_mask_q[c];
    assign below_slot = (Tracks'(1) << free_slot_q[c][SlotBits-1:0]) - Tracks'(1);

    a_free_current: assert property (!stale_q[c] |-> free_valid_q[c] == (|free_bits));
    a_free_lowest: assert property (!stale_q[c] && free_valid_q[c]
                                    |-> free_bits[free_slot_q[c][SlotBits-1:0]]
                                        && (free_bits & below_slot) == '0);
  end

  // Words written since the slot was last freed; a read of any other word
  // would show data of an earlier owner.
  logic [RowWidth-1:0] written_q [Rows];
  logic [Tracks-1:0]   valid_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q    <= '{default: '0};
      valid_prev_q <= '0;
    end else begin
      valid_prev_q <= valid_q;
      if (grant_write) begin
        written_q[grant_addr] <= written_q[grant_addr] | grant_req.word_mask;
      end
      for (int s = 0; s < Tracks; s++) begin
        if (valid_prev_q[s] && !valid_q[s]) begin
          for (int r = 0; r < RowsPerSlot; r++) begin
            written_q[s*RowsPerSlot+r] <= '0;
          end
        end
      end
    end
  end

  a_read_after_birth: assert property (grant_read && chk_ok |-> written_q[grant_addr] == '1);
`endif

endmodule
