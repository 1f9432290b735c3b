// CFAR tests of one cell a cycle and the detection record, three register stages.
module ovf_rdp_cfar_test
  import ovf_rdp_pkg::*;
#(
  localparam int unsigned DopplerSumWidth = PowerWidth + $clog2(MaxTrainDoppler),
  localparam int unsigned RangeSumWidth   = PowerWidth + $clog2(MaxTrainRange),
  localparam int unsigned TrainingWidth   = PowerWidth + $clog2(2 * MaxTrainDoppler),
  localparam int unsigned ProductWidth    = TrainingWidth + 16,
  localparam int unsigned LogWidthN       = 3
) (
  input  logic                              clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                              rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                              clear_i,
  // settings
  input  logic                              doppler_test_i,
  input  logic                              range_test_i,
  input  logic                              peak_test_i,
  input  logic        [                1:0] doppler_mode_i,
  input  logic        [                1:0] range_mode_i,
  input  logic        [                2:0] doppler_train_log_i,
  input  logic        [                2:0] range_train_log_i,
  input  logic        [               15:0] doppler_alpha_i,
  input  logic        [               15:0] range_alpha_i,
  input  logic        [      SizeWidth-1:0] min_range_i,
  input  logic        [      SizeWidth-1:0] max_range_i,
  // cell
  input  logic                              cell_valid_i,
  input  logic                              cell_last_i,
  input  logic        [      SizeWidth-1:0] cell_row_i,
  input  logic        [DopplerBinWidth-1:0] cell_bin_i,
  input  logic        [     PowerWidth-1:0] cell_value_i,
  input  logic        [     PowerWidth-1:0] doppler_lower_cell_i,
  input  logic        [     PowerWidth-1:0] doppler_upper_cell_i,
  input  logic        [DopplerSumWidth-1:0] doppler_lower_sum_i,
  input  logic        [DopplerSumWidth-1:0] doppler_upper_sum_i,
  input  logic        [     PowerWidth-1:0] range_above_i,
  input  logic                              range_above_used_i,
  input  logic        [     PowerWidth-1:0] range_below_i,
  input  logic                              range_below_used_i,
  input  logic        [  RangeSumWidth-1:0] range_lower_sum_i,
  input  logic                              range_lower_used_i,
  input  logic        [  RangeSumWidth-1:0] range_upper_sum_i,
  input  logic                              range_upper_used_i,
  // result, three cycles after the cell
  output logic        [                1:0] in_flight_o,
  output logic                              rec_valid_o,
  output rdp_record_t                       rec_o,
  output logic                              last_o
);

  typedef logic [TrainingWidth-1:0] training_t;

  typedef struct packed {
    training_t sum;
    logic [LogWidthN-1:0] count_log;  // log2 n
  } training_sum_t;

  // Whole training sum and cell count of a test from its two sides
  function automatic training_sum_t training(
    input logic [1:0] mode, input training_t lower, input training_t upper, input logic use_lower,
    input logic use_upper, input logic [LogWidthN-1:0] train_log);
    training_sum_t result;
    training_t     side;
    side = use_lower ? lower : upper;
    result.count_log = train_log;
    if (use_lower && use_upper) begin
      case (mode)
        CfarGreatestOf: result.sum = (lower > upper) ? lower : upper;
        CfarSmallestOf: result.sum = (lower < upper) ? lower : upper;
        default: begin
          result.sum       = lower + upper;
          result.count_log = train_log + 1'b1;
        end
      endcase
    end else if (mode == CfarCellAverage) begin
      result.sum       = side << 1;
      result.count_log = train_log + 1'b1;
    end else begin
      result.sum = side;
    end
    return result;
  endfunction

  // STAGE 1: TRAINING SUMS AND PEAK
  training_sum_t doppler_sum;
  training_sum_t range_sum;
  logic          peak;
  logic          in_limits;
  logic          lower_only;
  logic          upper_only;

  assign doppler_sum = training(
    doppler_mode_i,
    training_t'(doppler_lower_sum_i),
    training_t'(doppler_upper_sum_i),
    1'b1,
    1'b1,
    doppler_train_log_i
  );
  assign range_sum = training(
    range_mode_i,
    training_t'(range_lower_sum_i),
    training_t'(range_upper_sum_i),
    range_lower_used_i,
    range_upper_used_i,
    range_train_log_i
  );

  assign peak = (cell_value_i >= doppler_lower_cell_i)
             && (cell_value_i >= doppler_upper_cell_i)
             && (!range_above_used_i || cell_value_i >= range_above_i)
             && (!range_below_used_i || cell_value_i >= range_below_i);
  assign in_limits = (cell_row_i >= min_range_i) && (cell_row_i <= max_range_i);
  assign lower_only = range_test_i && range_lower_used_i && !range_upper_used_i;
  assign upper_only = range_test_i && range_upper_used_i && !range_lower_used_i;

  typedef struct packed {
    logic                       last;
    logic [SizeWidth-1:0]       row;
    logic [DopplerBinWidth-1:0] bin;
    logic [PowerWidth-1:0]      value;
    logic                       candidate;  // in the limits and the peak test passed
    rdp_record_flags_t          flags;
  } cell_t;

  logic          [2:0] valid_q;
  cell_t               cell_q    [3];
  training_sum_t       doppler_q;
  training_sum_t       range_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], cell_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (cell_valid_i) begin
      cell_q[0] <= '{
        last: cell_last_i,
        row: cell_row_i,
        bin: cell_bin_i,
        value: cell_value_i,
        candidate: in_limits && (!peak_test_i || peak),
        flags: '{
          range_upper_only: upper_only,
          range_lower_only: lower_only,
          peak_test: peak_test_i,
          range_test: range_test_i,
          doppler_test: doppler_test_i
        }
      };
      doppler_q <= doppler_sum;
      range_q <= range_sum;
    end
  end

  // STAGE 2: PRODUCTS
  localparam int unsigned ScaledWidth = PowerWidth + (1 << LogWidthN) + AlphaFraction;

  logic [ProductWidth-1:0] doppler_product_q;
  logic [ProductWidth-1:0] range_product_q;
  logic [ ScaledWidth-1:0] doppler_scaled_q;
  logic [ ScaledWidth-1:0] range_scaled_q;
  logic [  PowerWidth-1:0] doppler_noise_q;
  logic [  PowerWidth-1:0] range_noise_q;
  logic [             4:0] doppler_shift;  // log2 n + 8
  logic [             4:0] range_shift;

  assign doppler_shift = 5'(doppler_q.count_log) + 5'(AlphaFraction);
  assign range_shift   = 5'(range_q.count_log) + 5'(AlphaFraction);

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      cell_q[1]         <= cell_q[0];
      doppler_product_q <= ProductWidth'(doppler_q.sum) * ProductWidth'(doppler_alpha_i);
      range_product_q   <= ProductWidth'(range_q.sum) * ProductWidth'(range_alpha_i);
      doppler_scaled_q  <= ScaledWidth'(cell_q[0].value) << doppler_shift;
      range_scaled_q    <= ScaledWidth'(cell_q[0].value) << range_shift;
      doppler_noise_q   <= doppler_test_i ? PowerWidth'(doppler_q.sum >> doppler_q.count_log) : '0;
      range_noise_q     <= range_test_i ? PowerWidth'(range_q.sum >> range_q.count_log) : '0;
    end
  end

  // STAGE 3: COMPARE AND RECORD
  logic        detection;
  logic        doppler_pass;
  logic        range_pass;
  rdp_record_t record_q;
  logic        detection_q;

  assign doppler_pass = ProductWidth'(doppler_scaled_q) >= doppler_product_q;
  assign range_pass = ProductWidth'(range_scaled_q) >= range_product_q;
  assign detection    = cell_q[1].candidate
                     && (!doppler_test_i || doppler_pass)
                     && (!range_test_i || range_pass);

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      cell_q[2] <= cell_q[1];
      detection_q <= detection;
      record_q <= '{
        range_noise: range_noise_q,
        doppler_noise: doppler_noise_q,
        power: cell_q[1].value,
        flags: 8'(cell_q[1].flags),
        doppler_bin: cell_q[1].bin,
        range_bin: 16'(cell_q[1].row)
      };
    end
  end

  assign rec_valid_o = valid_q[2] && detection_q;
  assign rec_o       = record_q;
  assign last_o      = valid_q[2] && cell_q[2].last;
  assign in_flight_o = 2'(valid_q[0]) + 2'(valid_q[1]) + 2'(valid_q[2]);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_doppler_noise_fits :
  assert property (valid_q[0]
                   |-> (doppler_q.sum >> doppler_q.count_log) < (training_t'(1) << PowerWidth));
  a_range_noise_fits :
  assert property (valid_q[0]
                   |-> (range_q.sum >> range_q.count_log) < (training_t'(1) << PowerWidth));
`endif

endmodule
