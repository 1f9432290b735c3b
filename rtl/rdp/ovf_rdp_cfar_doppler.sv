// Circular Doppler window of the CFAR: running training sums over the CUT row stream.
module ovf_rdp_cfar_doppler
  import ovf_rdp_pkg::*;
#(
  localparam int unsigned Reach = MaxGuard + MaxTrainDoppler,  // cells each side of the CUT
  localparam int unsigned Span = 2 * Reach + 1,
  localparam int unsigned SpanBits = $clog2(Span),
  localparam int unsigned SumWidth = PowerWidth + $clog2(MaxTrainDoppler)
) (
  input  logic                       clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                       rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                       clear_i,
  input  logic [                2:0] guard_i,
  input  logic [                4:0] train_i,
  input  logic [                8:0] first_cell_i,  // push index of bin 0 in a row
  input  logic [     ChirpWidth-1:0] cells_i,       // C
  input  logic                       push_i,
  input  logic                       push_two_i,    // value_i then second_i, up to bin 0
  input  logic                       row_first_i,   // first value of a row
  input  logic [      SizeWidth-1:0] row_i,
  input  logic [     PowerWidth-1:0] value_i,
  input  logic [     PowerWidth-1:0] second_i,
  output logic                       two_ok_o,      // a double push now gives at most bin 0
  output logic                       row_end_o,     // this push gives bin C-1
  output logic                       cell_valid_o,  // one cycle after the push
  output logic [      SizeWidth-1:0] cell_row_o,
  output logic [DopplerBinWidth-1:0] cell_bin_o,
  output logic [     PowerWidth-1:0] cell_value_o,
  output logic [     PowerWidth-1:0] lower_cell_o,  // bin d-1
  output logic [     PowerWidth-1:0] upper_cell_o,  // bin d+1
  output logic [       SumWidth-1:0] sum_lower_o,
  output logic [       SumWidth-1:0] sum_upper_o
);

  localparam int unsigned Center = Reach;

  // TAP DECODE
  // The CUT sits at a fixed position and new values enter Gd + Td places
  // before it, so only the entry point and three taps depend on the window.
  // The settings hold for a frame, so the decode is registered.
  logic [SpanBits-1:0] entry;
  logic [    Span-1:0] at_entry_q;  // k == entry
  logic [    Span-1:0] after_entry_q;  // k == entry + 1
  logic [    Span-1:0] past_entry_q;  // k > entry
  logic [SpanBits-1:0] upper_leave_q;
  logic [SpanBits-1:0] lower_enter_q;
  logic [SpanBits-1:0] lower_leave_q;
  logic                wide_q;  // Td above one
  logic [         8:0] end_index_q;  // push index of bin C-1

  assign entry = SpanBits'(Center) - SpanBits'(guard_i) - SpanBits'(train_i);

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Span; k++) begin
      at_entry_q[k]    <= SpanBits'(k) == entry;
      after_entry_q[k] <= SpanBits'(k) == entry + 1'b1;
      past_entry_q[k]  <= SpanBits'(k) > entry;
    end
    upper_leave_q <= SpanBits'(Center) - SpanBits'(guard_i) - 1'b1;
    lower_enter_q <= SpanBits'(Center) + SpanBits'(guard_i);
    lower_leave_q <= SpanBits'(Center) + SpanBits'(guard_i) + SpanBits'(train_i);
    wide_q        <= train_i != 5'd1;
    end_index_q   <= first_cell_i + 9'(cells_i) - 1'b1;
  end

  // WINDOW REGISTER
  // A double push shifts by two with second_i as the newest value
  logic [PowerWidth-1:0] window_q[Span];

  for (genvar k = 0; k < Span; k++) begin : g_window
    logic [PowerWidth-1:0] one_back;
    logic [PowerWidth-1:0] two_back;

    if (k >= 2) begin : g_two
      assign one_back = row_first_i ? '0 : window_q[k-1];
      assign two_back = row_first_i ? '0 : window_q[k-2];
    end else if (k == 1) begin : g_one
      assign one_back = row_first_i ? '0 : window_q[0];
      assign two_back = '0;
    end else begin : g_none
      assign one_back = '0;
      assign two_back = '0;
    end

    always_ff @(posedge clk_i) begin
      if (push_i) begin
        if (at_entry_q[k]) begin
          window_q[k] <= push_two_i ? second_i : value_i;
        end else if (after_entry_q[k] && push_two_i) begin
          window_q[k] <= value_i;
        end else if (past_entry_q[k]) begin
          window_q[k] <= push_two_i ? two_back : one_back;
        end
      end
    end
  end

  // RUNNING SUMS
  // On a double push a window of one Doppler cell takes only the newest value
  logic                  wide;
  logic [PowerWidth-1:0] upper_enter_first;
  logic [PowerWidth-1:0] upper_enter_second;
  logic [PowerWidth-1:0] upper_leave_second;
  logic [PowerWidth-1:0] lower_enter_second;
  logic [PowerWidth-1:0] lower_leave_second;
  logic [  SumWidth+1:0] upper_next;
  logic [  SumWidth+1:0] lower_next;
  logic [  SumWidth-1:0] sum_upper_q;
  logic [  SumWidth-1:0] sum_lower_q;

  assign wide = wide_q;

  always_comb begin
    upper_enter_first  = push_two_i ? second_i : value_i;
    upper_enter_second = '0;
    upper_leave_second = '0;
    lower_enter_second = '0;
    lower_leave_second = '0;
    if (push_two_i) begin
      lower_enter_second = window_q[lower_enter_q-1'b1];
      lower_leave_second = window_q[lower_leave_q-1'b1];
      if (wide) begin
        upper_enter_second = value_i;
        upper_leave_second = window_q[upper_leave_q-1'b1];
      end
    end
  end

  assign upper_next = {2'b0, sum_upper_q} + (SumWidth + 2)'(upper_enter_first)
                    + (SumWidth + 2)'(upper_enter_second)
                    - (SumWidth + 2)'(window_q[upper_leave_q])
                    - (SumWidth + 2)'(upper_leave_second);
  assign lower_next = {2'b0, sum_lower_q} + (SumWidth + 2)'(window_q[lower_enter_q])
                    + (SumWidth + 2)'(lower_enter_second)
                    - (SumWidth + 2)'(window_q[lower_leave_q])
                    - (SumWidth + 2)'(lower_leave_second);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_upper_q <= '0;
      sum_lower_q <= '0;
    end else if (clear_i) begin
      sum_upper_q <= '0;
      sum_lower_q <= '0;
    end else if (push_i && row_first_i) begin
      sum_upper_q <= SumWidth'(upper_enter_first) + SumWidth'(upper_enter_second);
      sum_lower_q <= '0;
    end else if (push_i) begin
      sum_upper_q <= upper_next[SumWidth-1:0];
      sum_lower_q <= lower_next[SumWidth-1:0];
    end
  end

  // CELL OUTPUT
  logic [                8:0] index_q;
  logic [                8:0] index;
  logic [                8:0] last_index;
  logic                       emit;
  logic [                8:0] bin;
  logic                       cell_valid_q;
  logic [      SizeWidth-1:0] cell_row_q;
  logic [DopplerBinWidth-1:0] cell_bin_q;

  // A double push may end on bin 0. The push flags come from registers, as
  // they steer the whole window.
  logic [                8:0] index_next;
  logic                       two_ok_q;
  logic                       row_end_q;

  assign index      = row_first_i ? '0 : index_q;
  assign last_index = index + 9'(push_two_i);
  assign index_next = last_index + 1'b1;
  assign bin        = last_index - first_cell_i;
  assign emit       = (last_index >= first_cell_i) && (bin < 9'(cells_i));
  assign two_ok_o   = row_first_i || two_ok_q;
  assign row_end_o  = !row_first_i && row_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q      <= '0;
      two_ok_q     <= 1'b1;
      row_end_q    <= 1'b0;
      cell_valid_q <= 1'b0;
      cell_row_q   <= '0;
      cell_bin_q   <= '0;
    end else if (clear_i) begin
      index_q      <= '0;
      two_ok_q     <= 1'b1;
      row_end_q    <= 1'b0;
      cell_valid_q <= 1'b0;
      cell_row_q   <= '0;
      cell_bin_q   <= '0;
    end else begin
      cell_valid_q <= push_i && emit;
      if (push_i) begin
        index_q    <= index_next;
        two_ok_q   <= index_next < first_cell_i;
        row_end_q  <= index_next == end_index_q;
        cell_row_q <= row_i;
        cell_bin_q <= bin[DopplerBinWidth-1:0];
      end
    end
  end

  assign cell_valid_o = cell_valid_q;
  assign cell_row_o   = cell_row_q;
  assign cell_bin_o   = cell_bin_q;
  assign cell_value_o = window_q[Center];
  assign lower_cell_o = window_q[Center+1];
  assign upper_cell_o = window_q[Center-1];
  assign sum_lower_o  = sum_lower_q;
  assign sum_upper_o  = sum_upper_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_window_fits :
  assert property (push_i |-> 32'(guard_i) + 32'(train_i) <= Reach && train_i != '0);
  a_upper_sum_in_range :
  assert property (push_i && !row_first_i |-> upper_next[SumWidth+1:SumWidth] == '0);
  a_lower_sum_in_range :
  assert property (push_i && !row_first_i |-> lower_next[SumWidth+1:SumWidth] == '0);
  a_two_before_cells :
  assert property (push_two_i |-> push_i && two_ok_o && index < first_cell_i);
  a_row_end :
  assert property (push_i && !push_two_i |-> row_end_o == (emit && bin == 9'(cells_i) - 1'b1));
`endif

endmodule
