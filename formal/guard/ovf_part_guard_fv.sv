// Formal harness of the partition guard at four clients and 64 slots.
module ovf_part_guard_fv
  import ovf_pkg::*;
(
  input logic                             clk_i,
  input logic                             rst_ni,
  input ovf_partition_t                   stage_i         [4],
  input logic           [            3:0] client_enable_i,
  input logic           [            3:0] frame_busy_i,
  input logic           [            3:0] desc_valid_i,
  input logic           [            3:0] rd_outstanding_i,
  input logic           [            3:0] wr_outstanding_i,
  input logic           [            3:0] soft_reset_busy_i,
  input logic                             commit_valid_i,
  input logic           [ClientWidth-1:0] commit_client_i,
  input logic                             rd_chk_load_i,
  input logic                             rd_chk_next_valid_i,
  input logic           [ClientWidth-1:0] rd_chk_next_client_i,
  input logic           [  AddrWidth-1:0] rd_chk_next_addr_i,
  input logic           [  AddrWidth-1:0] rd_chk_next_last_i,
  input logic                             wr_chk_load_i,
  input logic                             wr_chk_next_valid_i,
  input logic           [ClientWidth-1:0] wr_chk_next_client_i,
  input logic           [  AddrWidth-1:0] wr_chk_next_addr_i,
  input logic           [  AddrWidth-1:0] wr_chk_next_last_i
);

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

  logic           [3:0] commit_ready;
  logic                 commit_ok;
  ovf_partition_t       active       [4];
  logic                 commit_clear;
  ovf_partition_t       commit_old;
  ovf_partition_t       commit_new;
  logic                 rd_chk_ok;
  logic                 wr_chk_ok;
  logic           [3:0] read_refused;
  logic           [3:0] write_refused;
  logic           [3:0] fault;
  logic           [3:0] client_busy;

  assign commit_ok   = commit_ready[commit_client_i];
  assign client_busy = client_enable_i | frame_busy_i | desc_valid_i
                     | rd_outstanding_i | wr_outstanding_i | soft_reset_busy_i;

  ovf_part_guard #(
    .Cfg(Cfg)
  ) u_guard (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .stage_i             (stage_i),
    .client_enable_i     (client_enable_i),
    .frame_busy_i        (frame_busy_i),
    .desc_valid_i        (desc_valid_i),
    .rd_outstanding_i    (rd_outstanding_i),
    .wr_outstanding_i    (wr_outstanding_i),
    .soft_reset_busy_i   (soft_reset_busy_i),
    .commit_valid_i      (commit_valid_i),
    .commit_client_i     (commit_client_i),
    .commit_ready_o      (commit_ready),
    .active_o            (active),
    .commit_clear_o      (commit_clear),
    .commit_old_o        (commit_old),
    .commit_new_o        (commit_new),
    .rd_chk_load_i       (rd_chk_load_i),
    .rd_chk_next_valid_i (rd_chk_next_valid_i),
    .rd_chk_next_client_i(rd_chk_next_client_i),
    .rd_chk_next_addr_i  (rd_chk_next_addr_i),
    .rd_chk_next_last_i  (rd_chk_next_last_i),
    .rd_chk_ok_o         (rd_chk_ok),
    .wr_chk_load_i       (wr_chk_load_i),
    .wr_chk_next_valid_i (wr_chk_next_valid_i),
    .wr_chk_next_client_i(wr_chk_next_client_i),
    .wr_chk_next_addr_i  (wr_chk_next_addr_i),
    .wr_chk_next_last_i  (wr_chk_next_last_i),
    .wr_chk_ok_o         (wr_chk_ok),
    .read_refused_o      (read_refused),
    .write_refused_o     (write_refused),
    .fault_o             (fault)
  );

  // RESET AT START
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  // PROPERTIES
  // The checks answer for the slots held in the guard
  logic [3:0]             window_valid;
  logic                   rd_valid;
  logic [ClientWidth-1:0] rd_client;
  logic [  AddrWidth-1:0] rd_addr;
  logic [  AddrWidth-1:0] rd_last;
  logic                   wr_valid;
  logic [ClientWidth-1:0] wr_client;
  logic [  AddrWidth-1:0] wr_addr;
  logic [  AddrWidth-1:0] wr_last;

  assign window_valid = u_guard.window_valid_q;
  assign rd_valid     = u_guard.rd_slot_q.valid;
  assign rd_client    = u_guard.rd_slot_q.client;
  assign rd_addr      = u_guard.rd_slot_q.addr;
  assign rd_last      = u_guard.rd_slot_q.last;
  assign wr_valid     = u_guard.wr_slot_q.valid;
  assign wr_client    = u_guard.wr_slot_q.client;
  assign wr_addr      = u_guard.wr_slot_q.addr;
  assign wr_last      = u_guard.wr_slot_q.last;

  always_comb begin
    if (rst_ni) begin
      // granted accesses lie inside the client's committed range
      assert (!rd_chk_ok || (window_valid[rd_client]
                             && rd_addr >= active[rd_client].base
                             && rd_addr <= rd_last
                             && rd_last <= active[rd_client].limit));
      assert (!wr_chk_ok || (window_valid[wr_client]
                             && wr_addr >= active[wr_client].base
                             && wr_addr <= wr_last
                             && wr_last <= active[wr_client].limit));

      // a refused burst is reported for its own client only
      assert (read_refused == ((rd_valid && !rd_chk_ok) ? 4'd1 << rd_client : 4'd0));
      assert (write_refused == ((wr_valid && !wr_chk_ok) ? 4'd1 << wr_client : 4'd0));

      // a commit is accepted only for an idle client
      assert (!(commit_valid_i && commit_ok) || !client_busy[commit_client_i]);

      for (int c = 0; c < 4; c++) begin
        // committed ranges are well formed
        assert (active[c].first <= active[c].last && active[c].last < 9'(Cfg.Tracks));
        assert (!window_valid[c] || (active[c].base <= active[c].limit
                                     && active[c].limit[AddrWidth-1:Cfg.AxiAddrWidth] == '0));

        // committed ranges never overlap
        for (int other = c + 1; other < 4; other++) begin
          assert (active[c].last < active[other].first || active[other].last < active[c].first);
          assert (!(window_valid[c] && window_valid[other])
                  || active[c].limit < active[other].base
                  || active[other].limit < active[c].base);
        end
      end
    end
  end

endmodule
