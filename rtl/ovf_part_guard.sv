// Partition registers of every client and the checks of every track and AXI access.
module ovf_part_guard
  import ovf_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                             clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                             rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  ovf_partition_t                   stage_i         [Cfg.Clients],
  input  logic           [Cfg.Clients-1:0] client_enable_i,
  input  logic           [Cfg.Clients-1:0] frame_busy_i,
  input  logic           [Cfg.Clients-1:0] desc_valid_i,
  input  logic           [Cfg.Clients-1:0] rd_outstanding_i,
  input  logic           [Cfg.Clients-1:0] wr_outstanding_i,
  input  logic           [Cfg.Clients-1:0] soft_reset_busy_i,
  input  logic                             commit_valid_i,
  input  logic           [ClientWidth-1:0] commit_client_i,
  output logic           [Cfg.Clients-1:0] commit_ready_o,
  output ovf_partition_t                   active_o        [Cfg.Clients],
  output logic                             commit_clear_o,
  output ovf_partition_t                   commit_old_o,
  output ovf_partition_t                   commit_new_o,
  input  logic                             rd_chk_load_i,
  input  logic                             rd_chk_next_valid_i,
  input  logic           [ClientWidth-1:0] rd_chk_next_client_i,
  input  logic           [  AddrWidth-1:0] rd_chk_next_addr_i,
  input  logic           [  AddrWidth-1:0] rd_chk_next_last_i,
  output logic                             rd_chk_ok_o,
  input  logic                             wr_chk_load_i,
  input  logic                             wr_chk_next_valid_i,
  input  logic           [ClientWidth-1:0] wr_chk_next_client_i,
  input  logic           [  AddrWidth-1:0] wr_chk_next_addr_i,
  input  logic           [  AddrWidth-1:0] wr_chk_next_last_i,
  output logic                             wr_chk_ok_o,
  output logic           [Cfg.Clients-1:0] read_refused_o,
  output logic           [Cfg.Clients-1:0] write_refused_o,
  output logic           [Cfg.Clients-1:0] fault_o
);

  localparam int unsigned Clients        = Cfg.Clients;
  localparam int unsigned Tracks         = Cfg.Tracks;
  localparam int unsigned SlotsPerClient = Tracks / Clients;
  localparam int unsigned IndexWidth     = (Clients > 1) ? $clog2(Clients) : 1;
  localparam int unsigned WindowWidth    = (Cfg.AxiAddrWidth < AddrWidth) ? Cfg.AxiAddrWidth
                                                                         : AddrWidth;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [WindowWidth-1:0] window_addr_t;

  // Windows are held and compared at the width of the AXI address. A
  // window is in bounds by the commit rule, so every wider compare reduces
  // to this width once the upper bits of the request are known to be zero.
  typedef struct packed {
    logic [SlotWidth-1:0] first;
    logic [SlotWidth-1:0] last;
    window_addr_t         base;
    window_addr_t         limit;
  } held_t;

  held_t              active_q       [Clients];
  logic [Clients-1:0] window_valid_q;  // a window was committed since reset
  logic               commit_clear_q;
  held_t              commit_old_q;
  held_t              commit_new_q;
  logic [Clients-1:0] fault_q;

  // Out-of-range client indices are refused, so the index is only narrowed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t narrow(logic [ClientWidth-1:0] client);
    return index_t'(client);
  endfunction

  function automatic window_addr_t low(logic [AddrWidth-1:0] addr);
    return window_addr_t'(addr);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic built(logic [ClientWidth-1:0] client);
    return 32'(client) < Clients;
  endfunction

  function automatic logic in_bounds(logic [AddrWidth-1:0] addr);
    if (Cfg.AxiAddrWidth >= AddrWidth) begin
      return 1'b1;
    end
    return (addr >> Cfg.AxiAddrWidth) == '0;
  endfunction

  function automatic ovf_partition_t widen(held_t held);
    return '{
      first: held.first,
      last:  held.last,
      base:  AddrWidth'(held.base),
      limit: AddrWidth'(held.limit)
    };
  endfunction

  // COMMIT CHECK
  // The checks of every staged partition are registered, and the write only
  // selects a result. The staged value they were made on is the one
  // committed, and the cycle after a commit is refused because the results
  // still hold the old active ranges. An APB access gives both a cycle of
  // slack, so the register port sees no change. Busy is applied in the
  // commit cycle itself. The register file selects its client's result from
  // commit_ready_o by itself, so the commit index does not pass through.
  held_t              stage_seen_q[Clients];
  logic [Clients-1:0] stage_ok_q;
  logic [Clients-1:0] stage_ok;
  logic [Clients-1:0] client_busy;
  index_t             commit_index;
  held_t              commit_stage;
  logic               commit_ok;

  // The overlap compares use the low bits only. They decide nothing unless
  // the staged window is in bounds, and then the low bits are the address.
  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      stage_ok[c] = (stage_i[c].first <= stage_i[c].last)
                 && (32'(stage_i[c].last) < Tracks)
                 && in_bounds(stage_i[c].base)
                 && in_bounds(stage_i[c].limit)
                 && (low(stage_i[c].base) <= low(stage_i[c].limit));
      for (int unsigned other = 0; other < Clients; other++) begin
        if (other != c) begin
          if (stage_i[c].first <= active_q[other].last
              && active_q[other].first <= stage_i[c].last) begin
            stage_ok[c] = 1'b0;
          end
          if (window_valid_q[other]
              && low(stage_i[c].base) <= active_q[other].limit
              && active_q[other].base <= low(stage_i[c].limit)) begin
            stage_ok[c] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_ok_q   <= '0;
      stage_seen_q <= '{default: '0};
    end else begin
      stage_ok_q <= stage_ok;
      for (int unsigned c = 0; c < Clients; c++) begin
        stage_seen_q[c] <= '{
          first: stage_i[c].first,
          last:  stage_i[c].last,
          base:  low(stage_i[c].base),
          limit: low(stage_i[c].limit)
        };
      end
    end
  end

  // Any frame, queued descriptor or transfer keeps the partition locked
  assign client_busy = client_enable_i | frame_busy_i | desc_valid_i
                     | rd_outstanding_i | wr_outstanding_i | soft_reset_busy_i;

  assign commit_ready_o = stage_ok_q & ~client_busy & {Clients{!commit_clear_q}};
  assign commit_index   = narrow(commit_client_i);
  assign commit_stage   = stage_seen_q[commit_index];
  assign commit_ok      = built(commit_client_i) && commit_ready_o[commit_index];

  // ACCESS CHECKS
  // Each AXI check slot is mirrored here, loaded on the same condition as
  // the slot of the AXI unit, so the answer is computed from our own flops.
  typedef struct packed {
    logic                   valid;
    logic [ClientWidth-1:0] client;
    logic [AddrWidth-1:0]   addr;
    logic [AddrWidth-1:0]   last;
  } slot_t;

  slot_t        rd_slot_q;
  slot_t        wr_slot_q;
  window_addr_t rd_base;
  window_addr_t rd_limit;
  window_addr_t wr_base;
  window_addr_t wr_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_slot_q <= '0;
      wr_slot_q <= '0;
    end else begin
      if (rd_chk_load_i) begin
        rd_slot_q.valid <= rd_chk_next_valid_i;
        if (rd_chk_next_valid_i) begin
          rd_slot_q.client <= rd_chk_next_client_i;
          rd_slot_q.addr   <= rd_chk_next_addr_i;
          rd_slot_q.last   <= rd_chk_next_last_i;
        end
      end
      if (wr_chk_load_i) begin
        wr_slot_q.valid <= wr_chk_next_valid_i;
        if (wr_chk_next_valid_i) begin
          wr_slot_q.client <= wr_chk_next_client_i;
          wr_slot_q.addr   <= wr_chk_next_addr_i;
          wr_slot_q.last   <= wr_chk_next_last_i;
        end
      end
    end
  end

  assign rd_base  = active_q[narrow(rd_slot_q.client)].base;
  assign rd_limit = active_q[narrow(rd_slot_q.client)].limit;
  assign wr_base  = active_q[narrow(wr_slot_q.client)].base;
  assign wr_limit = active_q[narrow(wr_slot_q.client)].limit;

  assign rd_chk_ok_o = built(rd_slot_q.client)
                    && window_valid_q[narrow(rd_slot_q.client)]
                    && in_bounds(rd_slot_q.addr)
                    && in_bounds(rd_slot_q.last)
                    && (low(rd_slot_q.addr) <= low(rd_slot_q.last))
                    && (low(rd_slot_q.addr) >= rd_base)
                    && (low(rd_slot_q.last) <= rd_limit);

  assign wr_chk_ok_o = built(wr_slot_q.client)
                    && window_valid_q[narrow(wr_slot_q.client)]
                    && in_bounds(wr_slot_q.addr)
                    && in_bounds(wr_slot_q.last)
                    && (low(wr_slot_q.addr) <= low(wr_slot_q.last))
                    && (low(wr_slot_q.addr) >= wr_base)
                    && (low(wr_slot_q.last) <= wr_limit);

  // PARTITION REGISTERS
  // The reset window of base 0 and limit 0 grants nothing and takes no part
  // in the overlap check until the client commits a window.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < Clients; c++) begin
        active_q[c].first <= SlotWidth'(c * SlotsPerClient);
        active_q[c].last  <= SlotWidth'((c + 1) * SlotsPerClient - 1);
        active_q[c].base  <= '0;
        active_q[c].limit <= '0;
      end
      window_valid_q <= '0;
    end else if (commit_valid_i && commit_ok) begin
      active_q[commit_index]       <= commit_stage;
      window_valid_q[commit_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_clear_q <= 1'b0;
      commit_old_q   <= '0;
      commit_new_q   <= '0;
    end else begin
      commit_clear_q <= commit_valid_i && commit_ok;
      if (commit_valid_i && commit_ok) begin
        commit_old_q <= active_q[commit_index];
        commit_new_q <= commit_stage;
      end
    end
  end

  for (genvar c = 0; c < Clients; c++) begin : g_active
    assign active_o[c] = widen(active_q[c]);
  end
  assign commit_clear_o = commit_clear_q;
  assign commit_old_o   = widen(commit_old_q);
  assign commit_new_o   = widen(commit_new_q);

  // REFUSALS AND FAULTS
  // Refusals are given by kind, so that frame control charges a refused read
  // to the frame whose list it belongs to. They are decoded from the slot
  // copies, which hold the same burst as the slots of the AXI unit.
  for (genvar c = 0; c < Clients; c++) begin : g_refused
    assign read_refused_o[c]  = rd_slot_q.valid && !rd_chk_ok_o && 32'(rd_slot_q.client) == c;
    assign write_refused_o[c] = wr_slot_q.valid && !wr_chk_ok_o && 32'(wr_slot_q.client) == c;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      fault_q <= read_refused_o | write_refused_o;
    end
  end

  assign fault_o = fault_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Granted accesses at full address width
  a_rd_granted_inside :
  assert property (rd_chk_ok_o |-> built(rd_slot_q.client)
                   && rd_slot_q.addr >= active_o[narrow(rd_slot_q.client)].base
                   && rd_slot_q.addr <= rd_slot_q.last
                   && rd_slot_q.last <= active_o[narrow(rd_slot_q.client)].limit);
  a_wr_granted_inside :
  assert property (wr_chk_ok_o |-> built(wr_slot_q.client)
                   && wr_slot_q.addr >= active_o[narrow(wr_slot_q.client)].base
                   && wr_slot_q.addr <= wr_slot_q.last
                   && wr_slot_q.last <= active_o[narrow(wr_slot_q.client)].limit);
  a_commit_idle_client :
  assert property (commit_valid_i && commit_ok |-> !client_busy[commit_index]);
  a_commit_clear :
  assert property (commit_valid_i && commit_ok |=> commit_clear_o);

  // The registered check agrees with the rule applied in the commit cycle
  a_commit_stage_settled :
  assert property (commit_valid_i && commit_ok |-> stage_i[commit_index] == widen(commit_stage));
  a_commit_rule_now :
  assert property (commit_valid_i && commit_ok |-> stage_ok[commit_index]);

  // $past is shared between generate iterations in Verilator 5.052, so the
  // previous partitions are kept in explicit registers.
  ovf_partition_t               active_past_q[Clients];
  logic           [Clients-1:0] committed_q;

  always_ff @(posedge clk_i) begin
    active_past_q <= active_o;
    for (int unsigned c = 0; c < Clients; c++) begin
      committed_q[c] <= commit_valid_i && commit_ok && commit_index == index_t'(c);
    end
  end

  for (genvar c = 0; c < Clients; c++) begin : g_client_check
    ovf_partition_t active;
    ovf_partition_t active_past;

    assign active      = active_o[c];
    assign active_past = active_past_q[c];

    a_slots_shaped :
    assert property (active.first <= active.last && 32'(active.last) < Tracks);
    a_window_shaped :
    assert property (window_valid_q[c] |-> active.base <= active.limit && in_bounds(active.limit));
    a_stable_unless_commit :
    assert property (!committed_q[c] |-> active == active_past);

    for (genvar other = c + 1; other < Clients; other++) begin : g_pair
      ovf_partition_t neighbour;

      assign neighbour = active_o[other];

      a_slots_disjoint :
      assert property (active.last < neighbour.first || neighbour.last < active.first);
      a_windows_disjoint :
      assert property (window_valid_q[c] && window_valid_q[other] |->
        active.limit < neighbour.base || neighbour.limit < active.base);
    end
  end
`endif

endmodule
