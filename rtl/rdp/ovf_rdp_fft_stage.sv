// Single-path delay feedback stage of the FFT: one radix-2 step over blocks of 2*2^Log samples.
module ovf_rdp_fft_stage
  import ovf_rdp_pkg::*;
#(
  parameter int unsigned Log = 0  // the delay line holds 2^Log samples
) (
  input  logic                        clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                        clear_i,
  input  logic                        advance_i,
  input  logic                        empty_i,    // no live sample anywhere in the chain
  input  logic        [MaxFftLog-1:0] mask_i,     // vector size minus one
  input  logic                        rotate_i,   // second step of a pair
  input  logic                        scale_i,
  input  rdp_sample_t                 data_i,
  input  logic        [MaxFftLog-1:0] index_i,    // position of data_i in its vector
  input  logic                        live_i,     // data_i belongs to a real vector
  output rdp_sample_t                 data_o,
  output logic        [MaxFftLog-1:0] index_o,
  output logic                        live_o,
  output logic        [          2:0] sat_o       // clamped in the previous cycle
);

  localparam int unsigned Length = 1 << Log;

  // CONTROL
  // The second half of each block meets the stored first half. The first
  // half of a vector pushes out the lower outputs of the vector before it,
  // whose live flag is kept from that vector's last sample.
  logic phase;
  logic rotate;
  logic from_previous;
  logic vector_end;
  logic previous_live_q;

  assign phase = index_i[Log];
  if (Log + 1 < MaxFftLog) begin : g_rotate
    assign rotate = rotate_i && index_i[Log+1];
  end else begin : g_no_rotate
    // Stage 9 only ever starts a pair of a 1,024-point transform
    logic unused_rotate;
    assign unused_rotate = rotate_i;
    assign rotate        = 1'b0;
  end
  assign from_previous = !phase && ((index_i & mask_i) < MaxFftLog'(Length));
  assign vector_end    = (index_i & mask_i) == mask_i;

  // BUTTERFLY AND DELAY LINE
  rdp_sample_t stored;
  rdp_sample_t sum;
  rdp_sample_t difference;
  logic [2:0] sat;

  ovf_rdp_fft_butterfly u_butterfly (
    .a_i         (stored),
    .b_i         (data_i),
    .rotate_i    (rotate),
    .scale_i     (scale_i),
    .sum_o       (sum),
    .difference_o(difference),
    .sat_o       (sat)
  );

  ovf_rdp_fft_delay #(
    .Length(Length),
    .Width ($bits(rdp_sample_t))
  ) u_delay (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .advance_i(advance_i),
    .data_i   (phase ? difference : data_i),
    .data_o   (stored)
  );

  // OUTPUT REGISTER
  rdp_sample_t                 data_q;
  logic        [MaxFftLog-1:0] index_q;
  logic                        live_q;
  logic        [          2:0] sat_q;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      data_q <= phase ? sum : stored;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q         <= '0;
      live_q          <= 1'b0;
      previous_live_q <= 1'b0;
      sat_q           <= '0;
    end else if (clear_i) begin
      index_q         <= '0;
      live_q          <= 1'b0;
      previous_live_q <= 1'b0;
      sat_q           <= '0;
    end else begin
      sat_q <= (advance_i && phase && live_i) ? sat : '0;
      if (advance_i) begin
        index_q <= index_i - MaxFftLog'(Length);
        live_q  <= from_previous ? previous_live_q : live_i;
      end
      if (empty_i) begin
        previous_live_q <= 1'b0;
      end else if (advance_i && vector_end) begin
        previous_live_q <= live_i;
      end
    end
  end

  assign data_o  = data_q;
  assign index_o = index_q;
  assign live_o  = live_q;
  assign sat_o   = sat_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_sat_range :
  assert property (sat_q <= 3'd4);
  a_stage_in_vector :
  assert property (mask_i >= MaxFftLog'(2 * Length - 1) || !advance_i);
  // Live samples come in whole vectors with consecutive positions
  logic                 seen_live_q;
  logic [MaxFftLog-1:0] seen_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_live_q  <= 1'b0;
      seen_index_q <= '0;
    end else if (clear_i) begin
      seen_live_q <= 1'b0;
    end else if (advance_i) begin
      seen_live_q  <= live_i && !vector_end;
      seen_index_q <= index_i;
    end
  end

  a_live_continues :
  assert property (advance_i && seen_live_q && !clear_i |-> live_i);
  a_index_steps :
  assert property (advance_i && seen_live_q && !clear_i
                   |-> (index_i & mask_i) == ((seen_index_q + 1'b1) & mask_i));
`endif

endmodule
