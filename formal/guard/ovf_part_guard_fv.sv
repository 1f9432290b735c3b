// Formal harness of the partition guard at four clients and 64 slots.
module ovf_part_guard_fv
  import ovf_pkg::*;
(
  input logic                             clk_i,
  input logic                             rst_ni,
  input ovf_partition_t                   stage_i         [4],
  input logic           [            3:0] client_busy_i,
  input logic                             commit_valid_i,
  input logic           [ClientWidth-1:0] commit_client_i,
  input logic                             trk_chk_valid_i,
  input logic           [ClientWidth-1:0] trk_chk_client_i,
  input logic           [  SlotWidth-1:0] trk_chk_slot_i,
  input logic                             rd_chk_valid_i,
  input logic           [ClientWidth-1:0] rd_chk_client_i,
  input logic           [  AddrWidth-1:0] rd_chk_addr_i,
  input logic           [  AddrWidth-1:0] rd_chk_last_i,
  input logic                             wr_chk_valid_i,
  input logic           [ClientWidth-1:0] wr_chk_client_i,
  input logic           [  AddrWidth-1:0] wr_chk_addr_i,
  input logic           [  AddrWidth-1:0] wr_chk_last_i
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

  logic                 commit_ok;
  ovf_partition_t       active       [4];
  logic                 commit_clear;
  ovf_partition_t       commit_old;
  ovf_partition_t       commit_new;
  logic                 trk_chk_ok;
  logic                 rd_chk_ok;
  logic                 wr_chk_ok;
  logic           [3:0] fault;

  ovf_part_guard #(
    .Cfg(Cfg)
  ) u_guard (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .stage_i         (stage_i),
    .client_busy_i   (client_busy_i),
    .commit_valid_i  (commit_valid_i),
    .commit_client_i (commit_client_i),
    .commit_ok_o     (commit_ok),
    .active_o        (active),
    .commit_clear_o  (commit_clear),
    .commit_old_o    (commit_old),
    .commit_new_o    (commit_new),
    .trk_chk_valid_i (trk_chk_valid_i),
    .trk_chk_client_i(trk_chk_client_i),
    .trk_chk_slot_i  (trk_chk_slot_i),
    .trk_chk_ok_o    (trk_chk_ok),
    .rd_chk_valid_i  (rd_chk_valid_i),
    .rd_chk_client_i (rd_chk_client_i),
    .rd_chk_addr_i   (rd_chk_addr_i),
    .rd_chk_last_i   (rd_chk_last_i),
    .rd_chk_ok_o     (rd_chk_ok),
    .wr_chk_valid_i  (wr_chk_valid_i),
    .wr_chk_client_i (wr_chk_client_i),
    .wr_chk_addr_i   (wr_chk_addr_i),
    .wr_chk_last_i   (wr_chk_last_i),
    .wr_chk_ok_o     (wr_chk_ok),
    .fault_o         (fault)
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
  logic [3:0] window_valid;

  assign window_valid = u_guard.window_valid_q;

  always_comb begin
    if (rst_ni) begin
      // granted accesses lie inside the client's committed range
      assert (!trk_chk_ok || (trk_chk_slot_i >= active[trk_chk_client_i].first
                              && trk_chk_slot_i <= active[trk_chk_client_i].last));
      assert (!rd_chk_ok || (window_valid[rd_chk_client_i]
                             && rd_chk_addr_i >= active[rd_chk_client_i].base
                             && rd_chk_addr_i <= rd_chk_last_i
                             && rd_chk_last_i <= active[rd_chk_client_i].limit));
      assert (!wr_chk_ok || (window_valid[wr_chk_client_i]
                             && wr_chk_addr_i >= active[wr_chk_client_i].base
                             && wr_chk_addr_i <= wr_chk_last_i
                             && wr_chk_last_i <= active[wr_chk_client_i].limit));

      // a commit is accepted only for an idle client
      assert (!(commit_valid_i && commit_ok) || !client_busy_i[commit_client_i]);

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
