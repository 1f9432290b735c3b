// Ring addressing of the CFAR: input pairs, the column walk and the Doppler feed.
module ovf_rdp_cfar_walk
  import ovf_rdp_pkg::*;
#(
  parameter  ovf_rdp_cfg_t Cfg       = RdpDefaultCfg,
  parameter  int unsigned  PairDepth = 8,
  parameter  int unsigned  CellDepth = 4,
  localparam int unsigned  Slots     = MaxRingRows,
  localparam int unsigned  SlotBits  = $clog2(Slots),
  localparam int unsigned  Pairs     = Cfg.MaxDopplerFft / 2,
  localparam int unsigned  PairBits  = $clog2(Pairs),
  localparam int unsigned  Roles     = 6
) (
  input  logic                                         clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                         rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                         clear_i,
  input  logic                                         setup_i,
  input  logic                                         running_i,
  // settings
  input  logic [         ChirpWidth-1:0]               cells_i,
  input  logic [           LogWidth-1:0]               cells_log_i,
  input  logic [          SizeWidth-1:0]               rows_i,
  input  logic [                    2:0]               range_guard_i,
  input  logic [                    3:0]               range_train_i,
  input  logic [                    3:0]               doppler_half_i,
  // power map
  input  logic                                         value_valid_i,
  input  logic [                   31:0]               value_i,
  output logic                                         value_ready_o,
  // ring
  output logic                                         wr_o,
  output logic [           SlotBits-1:0]               wr_slot_o,
  output logic [           PairBits-1:0]               wr_pair_o,
  output logic [                   63:0]               wr_data_o,
  output logic                                         col_rd_o,
  output logic [              Slots-1:0]               col_mask_o,
  output logic [           PairBits-1:0]               col_pair_o,
  output logic [              Roles-1:0][SlotBits-1:0] col_slot_o,
  output logic                                         dop_rd_o,
  output logic [           SlotBits-1:0]               dop_slot_o,
  output logic [           PairBits-1:0]               dop_pair_o,
  // column steps
  output logic                                         step_first_row_o,
  output logic                                         step_emit_o,
  output logic [          SizeWidth-1:0]               step_row_o,
  output logic [              Roles-1:0]               step_use_o,
  output logic                                         step_lower_used_o,
  output logic                                         step_upper_used_o,
  input  logic                                         col_pair_valid_i,
  input  logic [$clog2(CellDepth+1)-1:0]               col_level_i,
  // Doppler feed, with the ring data two cycles after dop_rd_o
  input  logic [$clog2(PairDepth+1)-1:0]               pair_level_i,
  output logic                                         feed_valid_o,
  output logic                                         feed_first_o,
  output logic [          SizeWidth-1:0]               feed_row_o
);

  localparam int unsigned PosWidth = $clog2((Cfg.MaxRangeFft + Slots) * Pairs + 1);
  localparam int unsigned RowWidth = SizeWidth + 2;  // signed, CUT rows start at -(Gr+Tr)

  // Ring read roles, in the order of the column unit
  localparam int unsigned LowerLeave = 0;
  localparam int unsigned LowerEnter = 1;
  localparam int unsigned Above = 2;
  localparam int unsigned Below = 3;
  localparam int unsigned UpperLeave = 4;
  localparam int unsigned UpperEnter = 5;

  typedef logic signed [RowWidth-1:0] row_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [PosWidth-1:0] pos_t;

  function automatic slot_t slot_step(input slot_t slot, input slot_t slots);
    return (slot == slots - 1'b1) ? '0 : slot + 1'b1;
  endfunction

  function automatic slot_t slot_wrap(input logic [SlotBits:0] slot, input slot_t slots);
    return (slot >= {1'b0, slots}) ? SlotBits'(slot - slots) : SlotBits'(slot);
  endfunction

  // SIZES
  logic  [  PairBits:0] pairs;  // C/2
  logic  [         8:0] feed_pairs;  // pair reads of a CUT row
  logic  [PairBits-1:0] feed_start;
  logic  [         3:0] range_reach;  // Gr + Tr
  slot_t                slots;  // 2(Gr + Tr) + 2
  pos_t                 ring_pairs;
  row_t                 first_row;

  assign pairs       = (PairBits + 1)'(cells_i >> 1);
  assign feed_pairs  = 9'(pairs) + 9'({doppler_half_i, 1'b0});
  assign feed_start  = PairBits'(pairs - (PairBits + 1)'(doppler_half_i));
  assign range_reach = 4'(range_guard_i) + range_train_i;
  assign slots       = SlotBits'({range_reach, 1'b0}) + SlotBits'(2);
  assign ring_pairs  = PosWidth'(slots) << (cells_log_i - 1'b1);
  assign first_row   = -row_t'(range_reach);

  // INPUT PAIRS
  logic                  accept;
  logic                  accept_high_q;
  logic [PowerWidth-1:0] low_q;
  logic [  PairBits-1:0] accept_pair_q;
  logic [ SizeWidth-1:0] accept_row_q;
  logic                  pend_valid_q;
  logic [          63:0] pend_data_q;

  assign value_ready_o = running_i && (accept_row_q < rows_i) && (!accept_high_q || !pend_valid_q);
  assign accept        = value_valid_i && value_ready_o;

  // WRITE SIDE
  logic                  wr_go;
  logic                  ring_free;
  logic                  wr_bank_busy;
  logic  [ PairBits-1:0] wr_pair_q;
  logic  [SizeWidth-1:0] wr_row_q;
  slot_t                 wr_slot_q;
  pos_t                  in_pairs_q;
  logic                  in_done;
  pos_t                  cut_done_q;

  assign in_done = (wr_row_q == rows_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_high_q <= 1'b0;
      accept_pair_q <= '0;
      accept_row_q  <= '0;
      pend_valid_q  <= 1'b0;
    end else if (clear_i) begin
      accept_high_q <= 1'b0;
      accept_pair_q <= '0;
      accept_row_q  <= '0;
      pend_valid_q  <= 1'b0;
    end else begin
      if (accept) begin
        accept_high_q <= !accept_high_q;
        if (accept_high_q) begin
          if (accept_pair_q == PairBits'(pairs - 1'b1)) begin
            accept_pair_q <= '0;
            accept_row_q  <= accept_row_q + 1'b1;
          end else begin
            accept_pair_q <= accept_pair_q + 1'b1;
          end
        end
      end
      pend_valid_q <= (pend_valid_q && !wr_go) || (accept && accept_high_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && !accept_high_q) begin
      low_q <= value_i;
    end
    if (accept && accept_high_q) begin
      pend_data_q <= {value_i, low_q};
    end
  end

  // A slot is free once the lagging window has read the row it holds, pair
  // by pair, so the input runs up to a row ahead of the entering row.
  assign ring_free = (in_pairs_q < ring_pairs) || (in_pairs_q < cut_done_q + pos_t'(pairs));
  assign wr_go     = pend_valid_q && ring_free && !wr_bank_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pair_q  <= '0;
      wr_row_q   <= '0;
      wr_slot_q  <= '0;
      in_pairs_q <= '0;
    end else if (clear_i) begin
      wr_pair_q  <= '0;
      wr_row_q   <= '0;
      wr_slot_q  <= '0;
      in_pairs_q <= '0;
    end else if (wr_go) begin
      in_pairs_q <= in_pairs_q + 1'b1;
      if (wr_pair_q == PairBits'(pairs - 1'b1)) begin
        wr_pair_q <= '0;
        wr_row_q  <= wr_row_q + 1'b1;
        wr_slot_q <= slot_step(wr_slot_q, slots);
      end else begin
        wr_pair_q <= wr_pair_q + 1'b1;
      end
    end
  end

  // PHASE
  // Column steps read in even cycles. The Doppler feed reads in odd cycles,
  // and in even cycles when the column step leaves its bank alone.
  logic phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else if (clear_i) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  // COLUMN WALK
  logic                               col_go;
  logic                               col_emit;
  logic                               col_credit;
  row_t                               col_row_q;
  logic  [PairBits-1:0]               col_pair_q;
  slot_t                              role_slot_q        [Roles];
  logic  [   Roles-1:0][SlotBits-1:0] role_slots;
  logic  [   Slots-1:0]               col_mask;
  logic  [   Roles-1:0]               role_use;
  row_t                               rows_signed;
  row_t                               range_guard_signed;
  row_t                               range_reach_signed;
  logic  [         1:0]               col_out_q;

  assign rows_signed = row_t'(rows_i);
  assign range_guard_signed = row_t'(range_guard_i);
  assign range_reach_signed = row_t'(range_reach);

  assign role_use[LowerLeave] = col_row_q > range_reach_signed;
  assign role_use[LowerEnter] = col_row_q > range_guard_signed;
  assign role_use[Above] = col_row_q > 0;
  assign role_use[Below] = (col_row_q >= -1) && (col_row_q + 1 < rows_signed);
  assign role_use[UpperLeave] = (col_row_q + range_guard_signed >= 0)
                             && (col_row_q + range_guard_signed < rows_signed);
  assign role_use[UpperEnter] = col_row_q + range_reach_signed < rows_signed;

  assign col_emit = col_row_q >= 0;
  assign col_credit = !col_emit || (32'(col_level_i) + 32'(col_out_q) < CellDepth);
  assign col_go     = running_i && !phase_q && (col_row_q < rows_signed)
                   && ((in_pairs_q > cut_done_q) || in_done) && col_credit;

  always_comb begin
    col_mask = '0;
    for (int role = 0; role < Roles; role++) begin
      role_slots[role] = role_slot_q[role];
      col_mask[role_slot_q[role]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_row_q  <= '0;
      col_pair_q <= '0;
      cut_done_q <= '0;
      col_out_q  <= '0;
      for (int role = 0; role < Roles; role++) begin
        role_slot_q[role] <= '0;
      end
    end else if (clear_i) begin
      col_row_q  <= '0;
      col_pair_q <= '0;
      cut_done_q <= '0;
      col_out_q  <= '0;
    end else if (setup_i) begin
      // Slots of the role rows of CUT row -(Gr+Tr), taken modulo 2(Gr+Tr)+2
      col_row_q <= first_row;
      role_slot_q[LowerLeave] <= SlotBits'(1);
      role_slot_q[LowerEnter] <= SlotBits'(range_train_i) + 1'b1;
      role_slot_q[Above] <= SlotBits'(range_reach) + 1'b1;
      role_slot_q[Below] <= slot_wrap((SlotBits + 1)'(range_reach) + (SlotBits + 1)'(3), slots);
      role_slot_q[UpperLeave] <= SlotBits'(range_reach) + SlotBits'(range_guard_i) + SlotBits'(2);
      role_slot_q[UpperEnter] <= '0;
    end else begin
      col_out_q <= col_out_q + 2'(col_go && col_emit) - 2'(col_pair_valid_i);
      if (col_go) begin
        cut_done_q <= cut_done_q + 1'b1;
        if (col_pair_q == PairBits'(pairs - 1'b1)) begin
          col_pair_q <= '0;
          col_row_q  <= col_row_q + 1'b1;
          for (int role = 0; role < Roles; role++) begin
            role_slot_q[role] <= slot_step(role_slot_q[role], slots);
          end
        end else begin
          col_pair_q <= col_pair_q + 1'b1;
        end
      end
    end
  end

  // DOPPLER FEED
  // Each CUT row is read as C + 4*ceil((Gd+Td)/2) cells from pair
  // C/2 - ceil((Gd+Td)/2) onwards, wrapping, so the window sees the row's
  // tail before bin 0 and its head again after bin C-1.
  logic                  feed_go;
  logic  [SizeWidth-1:0] feed_row_q;
  logic  [          8:0] feed_count_q;
  logic  [ PairBits-1:0] feed_pair_q;
  slot_t                 feed_slot_q;
  logic  [          1:0] feed_pipe_q;
  logic  [          1:0] feed_first_q;
  logic  [SizeWidth-1:0] feed_pipe_row_q[2];

  assign feed_go = running_i && (phase_q || !(col_go && col_mask[feed_slot_q]))
                && (feed_row_q < rows_i) && ((wr_row_q > feed_row_q) || in_done)
                && (32'(pair_level_i) + 32'(feed_pipe_q[0]) + 32'(feed_pipe_q[1]) < PairDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_row_q   <= '0;
      feed_count_q <= '0;
      feed_pair_q  <= '0;
      feed_slot_q  <= '0;
      feed_pipe_q  <= '0;
    end else if (clear_i) begin
      feed_row_q   <= '0;
      feed_count_q <= '0;
      feed_pair_q  <= '0;
      feed_slot_q  <= '0;
      feed_pipe_q  <= '0;
    end else if (setup_i) begin
      feed_pair_q <= feed_start;
    end else begin
      feed_pipe_q <= {feed_pipe_q[0], feed_go};
      if (feed_go) begin
        if (feed_count_q == feed_pairs - 1'b1) begin
          feed_count_q <= '0;
          feed_row_q   <= feed_row_q + 1'b1;
          feed_slot_q  <= slot_step(feed_slot_q, slots);
          feed_pair_q  <= feed_start;
        end else begin
          feed_count_q <= feed_count_q + 1'b1;
          feed_pair_q  <= (feed_pair_q == PairBits'(pairs - 1'b1)) ? '0 : feed_pair_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    feed_first_q       <= {feed_first_q[0], feed_count_q == '0};
    feed_pipe_row_q[0] <= feed_row_q;
    feed_pipe_row_q[1] <= feed_pipe_row_q[0];
  end

  assign wr_bank_busy = (col_go && col_mask[wr_slot_q]) || (feed_go && (feed_slot_q == wr_slot_q));

  // OUTPUTS
  assign wr_o = wr_go;
  assign wr_slot_o = wr_slot_q;
  assign wr_pair_o = wr_pair_q;
  assign wr_data_o = pend_data_q;
  assign col_rd_o = col_go;
  assign col_mask_o = col_mask;
  assign col_pair_o = col_pair_q;
  assign col_slot_o = role_slots;
  assign dop_rd_o = feed_go;
  assign dop_slot_o = feed_slot_q;
  assign dop_pair_o = feed_pair_q;
  assign step_first_row_o = col_row_q == first_row;
  assign step_emit_o = col_emit;
  assign step_row_o = SizeWidth'(col_row_q);
  assign step_use_o = role_use;
  assign step_lower_used_o = col_row_q >= range_reach_signed;
  assign step_upper_used_o = role_use[UpperEnter];
  assign feed_valid_o = feed_pipe_q[1];
  assign feed_first_o = feed_first_q[1];
  assign feed_row_o = feed_pipe_row_q[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_value_stable :
  assert property (value_valid_i && !value_ready_o && !clear_i |=> clear_i || value_valid_i && $stable(
      value_i));

  // Ring occupancy
  a_write_free_slot :
  assert property (wr_go |-> ring_free);
  a_input_bound :
  assert property (in_pairs_q <= ring_pairs || in_pairs_q <= cut_done_q + pos_t'(pairs));
  a_step_after_input :
  assert property (col_go |-> (in_pairs_q > cut_done_q) || in_done);
  // No pair of the row that takes the fed row's slot is written yet
  a_feed_row_resident :
  assert property (feed_go |-> (wr_row_q > feed_row_q || in_done)
                               && 32'(in_pairs_q) <= (32'(feed_row_q) + 32'(slots)) * 32'(pairs));
  a_slots_fit :
  assert property (running_i |-> slots <= SlotBits'(Slots));

  // Row counters
  a_col_row_range :
  assert property (running_i |-> col_row_q >= first_row && col_row_q <= rows_signed);
  a_feed_row_range :
  assert property (running_i |-> feed_row_q <= rows_i && wr_row_q <= rows_i);
  a_accept_ahead :
  assert property (accept_row_q >= wr_row_q);

`endif

endmodule
