// Radix-2^2 single-path delay feedback FFT of the range and Doppler passes.
module ovf_rdp_fft
  import ovf_rdp_pkg::*;
#(
  parameter ovf_rdp_cfg_t Cfg = RdpDefaultCfg
) (
  input  logic                        clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                        clear_i,
  input  logic        [ LogWidth-1:0] size_log_i,   // static during a pass
  input  logic        [MaxFftLog-1:0] scale_i,      // bit s scales radix-2 step s
  input  logic                        in_valid_i,
  input  rdp_sample_t                 in_i,
  output logic                        in_ready_o,
  output logic                        out_valid_o,
  output rdp_sample_t                 out_o,        // bins in natural order
  input  logic                        out_ready_i,
  input  logic                        drain_i,
  output logic                        idle_o,
  output logic        [          4:0] sat_o
);

  localparam int unsigned Stages = $clog2(Cfg.MaxRangeFft);
  localparam int unsigned LiveWidth = Stages + 3;  // counts up to four vectors
  localparam int unsigned PendingWidth = 12;
  localparam int unsigned SatOut = 31;

  // ADVANCE
  // The whole chain moves on one condition: a sample to take, real or a
  // drain dummy, and room for the sample at the output. A dummy vector is
  // committed at a vector boundary and runs to its end, so the output valid
  // never drops while it waits. Once no real sample is left the rest of the
  // dummy vector is dropped: the stages take their phase from the position
  // that travels with each sample, so a cut vector cannot mix into the next.
  logic [MaxFftLog-1:0] mask;
  logic [MaxFftLog-1:0] in_count_q;
  logic [LiveWidth-1:0] live_count_q;
  logic                 dummy_q;
  logic                 dummy;
  logic                 room;
  logic                 advance;
  logic                 empty;
  logic                 out_live;

  assign mask        = MaxFftLog'((1 << size_log_i) - 1);
  assign empty       = (live_count_q == '0);
  assign dummy       = dummy_q || (in_count_q == '0 && drain_i && !in_valid_i && !empty);
  assign room        = !out_live || out_ready_i;

  assign advance     = room && (in_valid_i || dummy) && !clear_i;
  assign in_ready_o  = room && !dummy_q && !clear_i;
  assign out_valid_o = out_live && (in_valid_i || dummy) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q   <= '0;
      dummy_q      <= 1'b0;
      live_count_q <= '0;
    end else if (clear_i) begin
      in_count_q   <= '0;
      dummy_q      <= 1'b0;
      live_count_q <= '0;
    end else begin
      dummy_q <= dummy && !empty && !(advance && in_count_q == mask);
      if (empty && dummy_q) begin
        in_count_q <= '0;
      end else if (advance) begin
        in_count_q <= (in_count_q + 1'b1) & mask;
      end
      if (advance) begin
        live_count_q <= live_count_q + LiveWidth'(!dummy) - LiveWidth'(out_live);
      end
    end
  end

  // INPUT REGISTER
  rdp_sample_t                 in_data_q;
  logic        [MaxFftLog-1:0] in_index_q;
  logic                        in_live_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      in_data_q <= dummy ? '0 : in_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_index_q <= '0;
      in_live_q  <= 1'b0;
    end else if (clear_i) begin
      in_index_q <= '0;
      in_live_q  <= 1'b0;
    end else if (advance) begin
      in_index_q <= in_count_q;
      in_live_q  <= !dummy;
    end
  end

  // STAGES
  // Stage j holds 2^j samples and runs radix-2 step size_log-1-j, so a
  // smaller vector enters further down the chain. Odd stages run the first
  // step of a pair. Even stages run the second step, or the radix-2 first
  // step when they are the entry stage of an odd size.
  rdp_sample_t                 link_data  [Stages+1];
  logic        [MaxFftLog-1:0] link_index [Stages+1];
  logic                        link_live  [Stages+1];
  logic        [          2:0] stage_sat  [  Stages];
  logic        [          1:0] twiddle_sat[  Stages];

  assign link_data[Stages]  = in_data_q;
  assign link_index[Stages] = in_index_q;
  assign link_live[Stages]  = in_live_q;

  for (genvar j = Stages - 1; j >= 0; j--) begin : g_stage
    logic                        entry;
    logic                        first_step;
    logic                        stage_advance;
    logic        [ LogWidth-1:0] step;
    rdp_sample_t                 stage_data;
    logic        [MaxFftLog-1:0] stage_index;
    logic                        stage_live;
    rdp_sample_t                 data;
    logic        [MaxFftLog-1:0] index;
    logic                        live;

    assign entry         = (size_log_i == LogWidth'(j + 1));
    assign first_step    = entry && (j % 2 == 0);
    assign stage_advance = advance && (LogWidth'(j) < size_log_i);
    assign step          = size_log_i - LogWidth'(j + 1);
    assign stage_data    = entry ? in_data_q : link_data[j+1];
    assign stage_index   = entry ? in_index_q : link_index[j+1];
    assign stage_live    = entry ? in_live_q : link_live[j+1];

    ovf_rdp_fft_stage #(
      .Log(j)
    ) u_stage (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .advance_i(stage_advance),
      .empty_i  (empty),
      .mask_i   (mask),
      .rotate_i ((j % 2 == 0) && !first_step),
      .scale_i  (scale_i[step]),
      .data_i   (stage_data),
      .index_i  (stage_index),
      .live_i   (stage_live),
      .data_o   (data),
      .index_o  (index),
      .live_o   (live),
      .sat_o    (stage_sat[j])
    );

    if (j % 2 == 0 && j >= 2) begin : g_twiddle
      ovf_rdp_fft_twiddle #(
        .Log(j)
      ) u_twiddle (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .advance_i   (stage_advance),
        .first_step_i(first_step),
        .data_i      (data),
        .index_i     (index),
        .live_i      (live),
        .data_o      (link_data[j]),
        .index_o     (link_index[j]),
        .live_o      (link_live[j]),
        .sat_o       (twiddle_sat[j])
      );
    end else begin : g_through
      assign link_data[j]   = data;
      assign link_index[j]  = index;
      assign link_live[j]   = live;
      assign twiddle_sat[j] = '0;
    end
  end

  // REORDER
  logic [MaxFftLog-1:0] out_index;

  ovf_rdp_fft_reorder #(
    .Log(Stages)
  ) u_reorder (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (clear_i),
    .advance_i (advance),
    .empty_i   (empty),
    .size_log_i(size_log_i),
    .mask_i    (mask),
    .data_i    (link_data[0]),
    .index_i   (link_index[0]),
    .live_i    (link_live[0]),
    .data_o    (out_o),
    .index_o   (out_index),
    .live_o    (out_live)
  );

  // SATURATIONS
  // Up to four clamps a stage and two a multiplier can fall in one cycle,
  // more than sat_o carries, so the surplus waits and goes out in later
  // cycles. The average stays below the port's limit.
  logic [PendingWidth-1:0] pending_q;
  logic [PendingWidth-1:0] raw;
  logic [PendingWidth-1:0] sent;

  always_comb begin
    raw = '0;
    for (int unsigned j = 0; j < Stages; j++) begin
      raw += PendingWidth'(stage_sat[j]) + PendingWidth'(twiddle_sat[j]);
    end
  end

  assign sent = (pending_q > PendingWidth'(SatOut)) ? PendingWidth'(SatOut) : pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (clear_i) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q - sent + raw;
    end
  end

  assign sat_o  = 5'(sent);
  assign idle_o = empty && !dummy_q && pending_q == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_out_stable :
  assert property (out_valid_o && !out_ready_i && !clear_i |=> clear_i || out_valid_o && $stable(out_o));
  a_in_stable :
  assert property (in_valid_i && !in_ready_o && !clear_i |=> clear_i || in_valid_i && $stable(in_i));
  a_live_count_range :
  assert property (live_count_q <= LiveWidth'(4 * Cfg.MaxRangeFft));
  a_live_count_exact :
  assert property (advance && out_live |-> live_count_q != '0);
  a_pending_range :
  assert property (pending_q < PendingWidth'(1 << (PendingWidth - 1)));
  a_size_range :
  assert property (!empty |-> size_log_i >= LogWidth'(4) && size_log_i <= LogWidth'(Stages));
  a_size_static :
  assert property (!empty && !clear_i |=> $stable(size_log_i) && $stable(scale_i));
  a_dummy_at_boundary :
  assert property (dummy && !dummy_q |-> in_count_q == '0);
  a_no_input_during_dummy :
  assert property (dummy_q |-> !in_ready_o);

  // Live bins leave in natural order, whole vectors at a time
  logic                 out_open_q;
  logic [MaxFftLog-1:0] out_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= 1'b0;
      out_next_q <= '0;
    end else if (clear_i) begin
      out_open_q <= 1'b0;
    end else if (advance && out_live) begin
      out_open_q <= out_index != mask;
      out_next_q <= (out_index + 1'b1) & mask;
    end
  end

  a_bins_in_order :
  assert property (advance && out_live |-> out_index == (out_open_q ? out_next_q : '0));
  a_vector_whole :
  assert property (advance && out_open_q |-> out_live);
  a_idle_clean :
  assert property (idle_o |-> !out_live && !dummy_q);
`endif

endmodule
