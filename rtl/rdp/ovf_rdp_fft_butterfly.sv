// Radix-2 butterfly of the FFT with the optional -j rotation and the step's scaling.
module ovf_rdp_fft_butterfly
  import ovf_rdp_pkg::*;
(
  input  rdp_sample_t       a_i,
  input  rdp_sample_t       b_i,
  input  logic              rotate_i,      // b taken as -j*b
  input  logic              scale_i,       // halve with rounding, else clamp
  output rdp_sample_t       sum_o,
  output rdp_sample_t       difference_o,
  output logic        [2:0] sat_o          // components clamped
);

  localparam int unsigned ExactBits = SampleBits + 1;
  localparam int unsigned Components = 4;  // sum and difference, I and Q

  typedef logic signed [ExactBits-1:0] exact_t;
  typedef logic signed [SampleBits-1:0] component_t;

  // EXACT SUMS
  // The rotation swaps and negates the components of b inside the 17-bit
  // sums, so -j*b is exact even for a component of -32768.
  exact_t a_re;
  exact_t a_im;
  exact_t b_re;
  exact_t b_im;
  exact_t exact[Components];

  assign a_re = exact_t'(a_i.i);
  assign a_im = exact_t'(a_i.q);
  assign b_re = exact_t'(b_i.i);
  assign b_im = exact_t'(b_i.q);

  always_comb begin
    if (rotate_i) begin
      exact[0] = a_re + b_im;
      exact[1] = a_im - b_re;
      exact[2] = a_re - b_im;
      exact[3] = a_im + b_re;
    end else begin
      exact[0] = a_re + b_re;
      exact[1] = a_im + b_im;
      exact[2] = a_re - b_re;
      exact[3] = a_im - b_im;
    end
  end

  // SCALE OR CLAMP
  // A scaled difference of 65535 rounds to 32768, which is clamped and
  // counted like any other.
  exact_t                      result  [Components];
  component_t                  reduced [Components];
  logic       [Components-1:0] clamped;

  for (genvar c = 0; c < Components; c++) begin : g_component
    // Zero-extend the rounding bit through a concatenation. The synthesis
    // front end sign-extends a bit-select of a signed named type to -1.
    assign result[c] = scale_i ? (exact[c] >>> 1) + exact_t'({1'b0, exact[c][0]}) : exact[c];
    assign clamped[c] = (result[c] > exact_t'(32767)) || (result[c] < exact_t'(-32768));
    assign reduced[c] = (result[c] > exact_t'(32767))  ? 16'sh7fff
                      : (result[c] < exact_t'(-32768)) ? 16'sh8000
                      : result[c][SampleBits-1:0];
  end

  assign sum_o.i        = reduced[0];
  assign sum_o.q        = reduced[1];
  assign difference_o.i = reduced[2];
  assign difference_o.q = reduced[3];
  assign sat_o          = 3'(clamped[0]) + 3'(clamped[1]) + 3'(clamped[2]) + 3'(clamped[3]);

  // ASSERTIONS
`ifndef SYNTHESIS
  // A scaled step can reach 32768 but never goes below -32768
  for (genvar c = 0; c < Components; c++) begin : g_floor
    always_comb begin
      if (scale_i) begin
        a_scaled_floor : assert (result[c] >= exact_t'(-32768));
      end
    end
  end
`endif

endmodule
