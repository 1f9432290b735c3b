// Residual pipeline: z - h with the azimuth wrapped into [-pi, pi).
module ovf_meas_residual
  import ovf_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  ovf_residual_req_t req_i,
    output logic              valid_o,
    output ovf_residual_t     res_o
);

  localparam int unsigned StageLatency = 3;
  localparam int unsigned Components = 3;
  localparam f32_t F32Pi = 32'h4049_0fdb;
  localparam f32_t F32TwoPi = 32'h40c9_0fdb;
  localparam int unsigned AzimuthIndex = 1;

  // DIFFERENCES
  f32_t diff[Components];

  for (genvar c = 0; c < Components; c++) begin : g_diff
    ovf_meas_fadd u_diff (
        .clk_i     (clk_i),
        .a_i       (req_i.z[c]),
        .b_i       (req_i.h[c]),
        .subtract_i(1'b1),
        .sum_o     (diff[c])
    );
  end

  // WRAP
  // The correction is added unconditionally and kept or dropped at the end,
  // so the compare runs beside the adder instead of in front of it.
  f32_t azimuth;
  f32_t wrapped;
  f32_t correction;
  logic above;
  logic below;

  assign azimuth = diff[AzimuthIndex];
  assign correction = {~azimuth[31], F32TwoPi[30:0]};
  assign above = !azimuth[31] && !ovf_meas_pkg::f32_is_nan(azimuth) && azimuth[30:0] >= F32Pi[30:0];
  assign below = azimuth[31] && !ovf_meas_pkg::f32_is_nan(azimuth) && azimuth[30:0] > F32Pi[30:0];

  ovf_meas_fadd u_wrap (
      .clk_i     (clk_i),
      .a_i       (azimuth),
      .b_i       (correction),
      .subtract_i(1'b0),
      .sum_o     (wrapped)
  );

  // DELAY LINES
  logic [2*StageLatency-1:0] valid_q;
  logic [  StageLatency-1:0] wrap_q;
  f32_t                      range_q  [  StageLatency];
  f32_t                      azimuth_q[  StageLatency];
  f32_t                      doppler_q[  StageLatency];
  logic [     LaneWidth-1:0] lane_q   [2*StageLatency];
  logic                      all_q    [2*StageLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2*StageLatency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    lane_q[0]    <= req_i.lane;
    all_q[0]     <= req_i.all_lanes;
    range_q[0]   <= diff[0];
    azimuth_q[0] <= azimuth;
    doppler_q[0] <= diff[2];
    wrap_q[0]    <= above | below;
    for (int i = 1; i < 2 * StageLatency; i++) begin
      lane_q[i] <= lane_q[i-1];
      all_q[i]  <= all_q[i-1];
    end
    for (int i = 1; i < StageLatency; i++) begin
      range_q[i]   <= range_q[i-1];
      azimuth_q[i] <= azimuth_q[i-1];
      doppler_q[i] <= doppler_q[i-1];
      wrap_q[i]    <= wrap_q[i-1];
    end
  end

  assign valid_o         = valid_q[2*StageLatency-1];
  assign res_o.y[0]      = range_q[StageLatency-1];
  assign res_o.y[1]      = wrap_q[StageLatency-1] ? wrapped : azimuth_q[StageLatency-1];
  assign res_o.y[2]      = doppler_q[StageLatency-1];
  assign res_o.lane      = lane_q[2*StageLatency-1];
  assign res_o.all_lanes = all_q[2*StageLatency-1];

`ifndef SYNTHESIS
  initial begin
    assert (2 * StageLatency == ResidualLatency)
    else $fatal(1, "residual stages do not match ResidualLatency");
  end
`endif

endmodule
