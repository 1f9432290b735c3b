// Twiddle multiplier after an even stage of the FFT, for a pair or for a radix-2 first step.
module ovf_rdp_fft_twiddle
  import ovf_rdp_pkg::*, ovf_rdp_twiddle_pkg::*;
#(
  parameter int unsigned Log = 2  // the stage before holds 2^Log samples, Log even
) (
  input  logic                        clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                        clear_i,
  input  logic                        advance_i,
  input  logic                        first_step_i,  // the stage before is the radix-2 first step
  input  rdp_sample_t                 data_i,
  input  logic        [MaxFftLog-1:0] index_i,
  input  logic                        live_i,
  output rdp_sample_t                 data_o,
  output logic        [MaxFftLog-1:0] index_o,
  output logic                        live_o,
  output logic        [          1:0] sat_o          // clamped in the previous cycle
);

  localparam int unsigned Depth = 4;  // registers from data_i to data_o
  localparam int unsigned ProductBits = SampleBits + TwiddleBits;

  typedef logic signed [ProductBits-1:0] product_t;
  typedef logic signed [ProductBits:0] total_t;

  // TABLE INDEX
  // The index counts steps of 1024/(4*2^Log) entries of W. After a pair of
  // blocks of 4*2^Log, quarter q of a block takes the exponent i*e_q with
  // e = 0, 2, 1, 3. After a first step over 2*2^Log, the lower half takes
  // the exponent 2i.
  logic [Log-1:0] offset;
  logic [    1:0] quarter;
  logic [Log+1:0] exponent;
  logic [Log+1:0] table_index;

  assign offset  = index_i[Log-1:0];
  assign quarter = index_i[Log+1:Log];

  always_comb begin
    exponent = '0;
    if (first_step_i) begin
      exponent = index_i[Log] ? (Log + 2)'(offset) : '0;
    end else begin
      case (quarter)
        2'd1:    exponent = (Log + 2)'(offset) << 1;
        2'd2:    exponent = (Log + 2)'(offset);
        2'd3:    exponent = ((Log + 2)'(offset) << 1) + (Log + 2)'(offset);
        default: exponent = '0;
      endcase
    end
    table_index = first_step_i ? exponent << 1 : exponent;
  end

  // STAGE TABLE
  // Entry k is the quarter-wave cosine at k*256/2^Log, so the stage keeps
  // only the 2^Log + 1 entries it reads.
  localparam int unsigned Entries = (1 << Log) + 1;

  typedef logic signed [TwiddleBits-1:0] cosine_t;

  cosine_t         cosine     [Entries];
  logic    [  1:0] quadrant;
  logic    [Log:0] near_index;
  logic    [Log:0] far_index;

  for (genvar k = 0; k < Entries; k++) begin : g_entry
    localparam cosine_t Value = quarter_cos(9'(k << (8 - Log)));
    assign cosine[k] = Value;
  end

  // PIPELINE
  // Index, twiddle, the four products and the rounded sums each take a
  // register, so no product feeds an adder in the same cycle.
  rdp_sample_t                          data_q        [    2];
  logic         [        MaxFftLog-1:0] index_q       [Depth];
  logic         [            Depth-1:0] live_q;
  logic         [              Log+1:0] table_index_q;
  rdp_twiddle_t                         twiddle_q;
  product_t                             re_re_q;
  product_t                             im_im_q;
  product_t                             re_im_q;
  product_t                             im_re_q;
  rdp_sample_t                          result_q;
  logic         [                  1:0] sat_q;

  total_t       real_total;
  total_t       imag_total;
  rdp_rounded_t real_part;
  rdp_rounded_t imag_part;

  assign quadrant   = table_index_q[Log+1:Log];
  assign near_index = {1'b0, table_index_q[Log-1:0]};
  assign far_index  = (Log + 1)'(1 << Log) - near_index;

  assign real_total = total_t'(re_re_q) - total_t'(im_im_q);
  assign imag_total = total_t'(re_im_q) + total_t'(im_re_q);
  assign real_part  = round_product(rdp_wide_t'(real_total));
  assign imag_part  = round_product(rdp_wide_t'(imag_total));

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      data_q[0]     <= data_i;
      table_index_q <= table_index;
      data_q[1]     <= data_q[0];
      twiddle_q     <= from_quarter(quadrant, cosine[near_index], cosine[far_index]);
      re_re_q       <= product_t'(data_q[1].i) * product_t'(twiddle_q.re);
      im_im_q       <= product_t'(data_q[1].q) * product_t'(twiddle_q.im);
      re_im_q       <= product_t'(data_q[1].i) * product_t'(twiddle_q.im);
      im_re_q       <= product_t'(data_q[1].q) * product_t'(twiddle_q.re);
      result_q.i    <= real_part.value;
      result_q.q    <= imag_part.value;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < Depth; k++) begin
        index_q[k] <= '0;
      end
      live_q <= '0;
      sat_q  <= '0;
    end else if (clear_i) begin
      live_q <= '0;
      sat_q  <= '0;
    end else begin
      sat_q <= '0;
      if (advance_i) begin
        index_q[0] <= index_i;
        live_q[0]  <= live_i;
        for (int unsigned k = 1; k < Depth; k++) begin
          index_q[k] <= index_q[k-1];
          live_q[k]  <= live_q[k-1];
        end
        if (live_q[Depth-2]) begin
          sat_q <= 2'(real_part.clamped) + 2'(imag_part.clamped);
        end
      end
    end
  end

  assign data_o  = result_q;
  assign index_o = index_q[Depth-1];
  assign live_o  = live_q[Depth-1];
  assign sat_o   = sat_q;

  // ROUNDING

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_table_range :
  assert property (advance_i |-> table_index < (Log + 2)'(3 << Log));
  a_sat_clear :
  assert property (advance_i && !clear_i && !live_q[Depth-2] |=> sat_q == '0);
  initial begin
    a_log_even : assert (Log % 2 == 0 && Log >= 2 && Log <= 8);
  end
`endif

endmodule
