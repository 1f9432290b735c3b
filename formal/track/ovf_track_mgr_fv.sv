// Formal harness of the track manager's partition check at two clients and eight slots.
module ovf_track_mgr_fv
  import ovf_pkg::*;
(
  input logic                                clk_i,
  input logic                                rst_ni,
  input ovf_frame_ctx_t                      frame_ctx_i    [2],
  input ovf_partition_t                      partition_i    [2],
  input logic                                commit_clear_i,
  input ovf_partition_t                      commit_old_i,
  input ovf_partition_t                      commit_new_i,
  input logic            [              1:0] client_clear_i,
  input logic                                eng_valid_i,
  input ovf_trk_req_t                        eng_req_i,
  input logic                                gate_valid_i,
  input ovf_trk_req_t                        gate_req_i,
  input logic                                fin_valid_i,
  input ovf_finish_req_t                     fin_req_i,
  input logic            [              1:0] out_start_i,
  input logic            [              1:0] wr_req_ready_i,
  input logic            [              1:0] wr_beat_ready_i,
  input logic            [              1:0] wr_resp_valid_i,
  input logic                                wr_resp_error_i,
  input logic            [TrackRowWidth-1:0] ram_rdata_i,    // read by the memory stub
  input logic                                rec_write_i     // read by the output buffer stub
);

  // The memory and the output buffer are stubs of this folder. The memory
  // keeps its request pins and returns free data, because the check does not
  // depend on what was stored. The output buffer only answers whether a
  // record place is free, and that answer is free too. Every other input is
  // free. Two clients of eight slots keep the client and slot compares of a
  // full build at a size the solver can close. The unit's own simulation
  // assertions are left out (SYNTHESIS), as some of them state rules of its
  // neighbours.
  localparam int unsigned Clients  = 2;
  localparam int unsigned Tracks   = 8;
  localparam int unsigned RowBits  = $clog2(Tracks * RowsPerSlot);
  localparam int unsigned SlotBits = $clog2(Tracks);

  localparam ovf_cfg_t Cfg = '{
    Clients: Clients,
    Tracks: Tracks,
    Detections: 256,
    Lanes: 8,
    DescQueueDepth: 4,
    ComplQueueDepth: 4,
    AxiAddrWidth: 40,
    AxiIdWidth: 4
  };

  logic                     eng_ready;
  logic                     eng_rvalid;
  logic                     gate_ready;
  logic                     gate_rvalid;
  logic [TrackRowWidth-1:0] rdata;
  logic [      Clients-1:0] chk_fault;
  logic                     fin_done;
  ovf_finish_rsp_t          fin_rsp;
  logic                     fin_drain;
  logic [       Tracks-1:0] slot_valid;
  logic [      Clients-1:0] free_valid;
  logic [    SlotWidth-1:0] free_slot      [Clients];
  logic [      Clients-1:0] out_room;
  logic [      Clients-1:0] out_idle;
  logic [      Clients-1:0] out_error;
  logic [             15:0] out_records    [Clients];
  logic [      Clients-1:0] out_overflow;
  logic [             15:0] npd_deleted    [Clients];
  logic [             15:0] below_rmin     [Clients];
  logic [             15:0] births         [Clients];
  logic [      Clients-1:0] wr_req_valid;
  ovf_wr_req_t              wr_req         [Clients];
  logic [      Clients-1:0] wr_beat_valid;
  ovf_wr_beat_t             wr_beat        [Clients];

  ovf_track_mgr #(
    .Cfg(Cfg)
  ) u_mgr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .frame_ctx_i    (frame_ctx_i),
    .partition_i    (partition_i),
    .commit_clear_i (commit_clear_i),
    .commit_old_i   (commit_old_i),
    .commit_new_i   (commit_new_i),
    .client_clear_i (client_clear_i),
    .eng_valid_i    (eng_valid_i),
    .eng_req_i      (eng_req_i),
    .eng_ready_o    (eng_ready),
    .eng_rvalid_o   (eng_rvalid),
    .gate_valid_i   (gate_valid_i),
    .gate_req_i     (gate_req_i),
    .gate_ready_o   (gate_ready),
    .gate_rvalid_o  (gate_rvalid),
    .rdata_o        (rdata),
    .chk_fault_o    (chk_fault),
    .fin_valid_i    (fin_valid_i),
    .fin_req_i      (fin_req_i),
    .fin_done_o     (fin_done),
    .fin_rsp_o      (fin_rsp),
    .fin_drain_o    (fin_drain),
    .slot_valid_o   (slot_valid),
    .free_valid_o   (free_valid),
    .free_slot_o    (free_slot),
    .out_start_i    (out_start_i),
    .out_room_o     (out_room),
    .out_idle_o     (out_idle),
    .out_error_o    (out_error),
    .out_records_o  (out_records),
    .out_overflow_o (out_overflow),
    .npd_deleted_o  (npd_deleted),
    .below_rmin_o   (below_rmin),
    .births_o       (births),
    .wr_req_valid_o (wr_req_valid),
    .wr_req_o       (wr_req),
    .wr_req_ready_i (wr_req_ready_i),
    .wr_beat_valid_o(wr_beat_valid),
    .wr_beat_o      (wr_beat),
    .wr_beat_ready_i(wr_beat_ready_i),
    .wr_resp_valid_i(wr_resp_valid_i),
    .wr_resp_error_i(wr_resp_error_i)
  );

  // RESET AT START
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  // The guard's proof shows that every committed range ends below Tracks,
  // which the slot field of the memory address relies on.
  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    for (int c = 0; c < Clients; c++) begin
      assume (32'(partition_i[c].last) < Tracks);
    end
  end

  // TAKEN REQUEST
  // A request is taken on its handshake. The finish phase's own request is
  // taken when the manager gives it the port.
  logic         own_valid;
  logic         own_ready;
  ovf_trk_req_t own_req;
  logic         eng_take;
  logic         gate_take;
  logic         own_take;
  logic         take;
  ovf_trk_req_t taken;
  logic         in_range;

  assign own_valid = u_mgr.own_valid;
  assign own_ready = u_mgr.own_ready;
  assign own_req   = u_mgr.own_req;

  assign eng_take  = eng_valid_i && eng_ready;
  assign gate_take = gate_valid_i && gate_ready;
  assign own_take  = own_valid && own_ready;
  assign take      = eng_take || gate_take || own_take;

  always_comb begin
    if (eng_take) begin
      taken = eng_req_i;
    end else if (gate_take) begin
      taken = gate_req_i;
    end else begin
      taken = own_req;
    end
  end

  // Inside the range of its client at the cycle of the take
  always_comb begin
    in_range = 1'b0;
    for (int c = 0; c < Clients; c++) begin
      if (32'(taken.client) == c) begin
        in_range = taken.slot >= partition_i[c].first && taken.slot <= partition_i[c].last;
      end
    end
  end

  // MEMORY PINS
  logic                 ram_req;
  logic                 ram_write;
  logic [  RowBits-1:0] ram_addr;
  logic [SlotWidth-1:0] ram_slot;

  assign ram_req   = u_mgr.u_tracks.req_i;
  assign ram_write = u_mgr.u_tracks.we_i;
  assign ram_addr  = u_mgr.u_tracks.addr_i;
  assign ram_slot  = SlotWidth'(ram_addr[RowBits-1:RowWidth]);

  // Write taken and not yet stored, with the range of its client at the take
  logic                 pend_valid_q;
  logic [  RowBits-1:0] pend_addr_q;
  logic [SlotWidth-1:0] pend_first_q;
  logic [SlotWidth-1:0] pend_last_q;
  logic                 take_write;
  logic                 store;

  assign take_write = take && taken.write && in_range;
  assign store      = ram_req && ram_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_addr_q  <= '0;
      pend_first_q <= '0;
      pend_last_q  <= '0;
    end else begin
      if (take_write) begin
        pend_valid_q <= 1'b1;
        pend_addr_q  <= {taken.slot[SlotBits-1:0], taken.row};
        pend_first_q <= partition_i[taken.client[0]].first;
        pend_last_q  <= partition_i[taken.client[0]].last;
      end else if (store) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  // Faults expected from the takes of the last cycle
  logic [Clients-1:0] fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        fault_q[c] <= take && !in_range && 32'(taken.client) == c;
      end
    end
  end

  // WAITING REQUESTS
  // The engine waits only while the finish phase drains the rows it asks
  // for, and the finish then has the port. The gate unit also waits for
  // every engine request, so its bound holds for a fair engine, which
  // requests for at most EngineRun cycles in a row and hands the finish a
  // new request only after EngineRun idle cycles of the finish. A trace
  // that breaks either rule clears fair_q, and the bound of the gate unit
  // is asserted only while fair_q is set. Both bounds are reached, and one
  // cycle less fails.
  localparam int unsigned EngineRun  = 2;
  localparam int unsigned EngineWait = 20;
  localparam int unsigned GateWait   = 56;
  localparam int unsigned CountWidth = 8;

  logic [CountWidth-1:0] eng_wait_q;
  logic [CountWidth-1:0] gate_wait_q;
  logic [CountWidth-1:0] eng_run_q;
  logic [CountWidth-1:0] fin_idle_q;
  logic                  fair_q;
  logic                  fair_now;

  function automatic logic [CountWidth-1:0] count_up(logic [CountWidth-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  assign fair_now = !(eng_valid_i && 32'(eng_run_q) >= EngineRun)
                 && !(u_mgr.fin_accept && 32'(fin_idle_q) < EngineRun);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_wait_q  <= '0;
      gate_wait_q <= '0;
      eng_run_q   <= '0;
      fin_idle_q  <= '1;
      fair_q      <= 1'b1;
    end else begin
      eng_wait_q  <= (eng_valid_i && !eng_ready) ? count_up(eng_wait_q) : '0;
      gate_wait_q <= (gate_valid_i && !gate_ready) ? count_up(gate_wait_q) : '0;
      eng_run_q   <= eng_valid_i ? count_up(eng_run_q) : '0;
      fin_idle_q  <= u_mgr.fin_busy ? '0 : count_up(fin_idle_q);
      fair_q      <= fair_q && fair_now;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // one take a cycle
      assert (32'(eng_take) + 32'(gate_take) + 32'(own_take) <= 1);

      // a read at the memory pins is the read taken in this cycle, inside its range
      if (ram_req && !ram_write) begin
        assert (take && !taken.write && in_range);
        assert (ram_addr == {taken.slot[SlotBits-1:0], taken.row});
        assert (ram_slot >= partition_i[taken.client[0]].first
                && ram_slot <= partition_i[taken.client[0]].last);
      end

      // a write at the memory pins is the write taken last, inside its range at the take
      if (store) begin
        assert (pend_valid_q);
        assert (ram_addr == pend_addr_q);
        assert (ram_slot >= pend_first_q && ram_slot <= pend_last_q);
      end

      // a taken read inside its range goes to the memory at once
      if (take && !taken.write && in_range) begin
        assert (ram_req && !ram_write);
      end

      // a buffered write goes to the memory in the next cycle without a read
      if (pend_valid_q && !(take && !taken.write)) begin
        assert (store);
      end

      // a refused take raises its client's fault once, one cycle later
      assert (chk_fault == fault_q);

      // bounded waits
      assert (32'(eng_wait_q) <= EngineWait);
      assert (!fair_q || 32'(gate_wait_q) <= GateWait);
    end
  end

endmodule
