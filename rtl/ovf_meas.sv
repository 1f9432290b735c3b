// Measurement unit: function calls for the engine and the residual pipeline.
module ovf_meas
  import ovf_pkg::*;
  import ovf_meas_pkg::*;
  import ovf_meas_ucode_pkg::*;
#(
    parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
    input  logic              clk_i,
    // Assertions disable on the reset, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  ovf_meas_ctx_t     meas_ctx_i     [Cfg.Clients],
    input  logic              req_valid_i,
    input  ovf_meas_req_t     req_i,
    output logic              req_ready_o,
    output logic              rsp_valid_o,
    output ovf_meas_rsp_t     rsp_o,
    input  logic              res_req_valid_i,
    input  ovf_residual_req_t res_req_i,
    output logic              res_valid_o,
    output ovf_residual_t     res_o
);

  localparam int unsigned Clients = Cfg.Clients;
  localparam int unsigned ClientIndexWidth = (Clients > 1) ? $clog2(Clients) : 1;
  localparam f32_t SincosLimit = 32'h4080_0000;  // 4.0

  // CALL
  logic                         accept;
  logic                         busy_q;
  logic           [PcWidth-1:0] pc_q;
  ovf_meas_func_e               func_q;
  meas_uop_t                    uop;
  ovf_meas_ctx_t                ctx;
  f32_t                         operand_q;
  f32_t                         r_min_q;
  logic                         override_q;
  logic                         override_flag_q;
  logic                         override;
  logic                         override_flag;

  assign accept      = req_valid_i && req_ready_o;
  assign req_ready_o = !busy_q;
  assign ctx         = meas_ctx_i[ClientIndexWidth'(req_i.client)];
  assign uop         = busy_q ? meas_ucode(func_q, pc_q) : '0;

  // Operands the datapath would answer differently than specified
  always_comb begin
    override      = 1'b0;
    override_flag = 1'b0;
    case (req_i.func)
      MeasModel: begin
        override = !f32_finite(req_i.operand[0]) || !f32_finite(req_i.operand[1]) ||
            !f32_finite(req_i.operand[2]) || !f32_finite(req_i.operand[3]) || !f32_finite(ctx.ex) ||
            !f32_finite(ctx.ey);
      end
      MeasRsqrt: begin
        override = req_i.operand[0][31] || req_i.operand[0][30:0] == '0 ||
            !f32_finite(req_i.operand[0]);
        override_flag = override;
      end
      MeasSincos: begin
        override      = req_i.operand[0][30:0] > SincosLimit[30:0];
        override_flag = override;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      pc_q            <= '0;
      func_q          <= MeasModel;
      override_q      <= 1'b0;
      override_flag_q <= 1'b0;
    end else if (accept) begin
      busy_q          <= 1'b1;
      pc_q            <= '0;
      func_q          <= req_i.func;
      override_q      <= override;
      override_flag_q <= override_flag;
    end else if (busy_q) begin
      busy_q <= !uop.done;
      pc_q   <= pc_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      operand_q <= req_i.operand[0];
      r_min_q   <= ctx.r_min;
    end
  end

  // REGISTER FILE
  xf_t rf_q[NumRegs];

  function automatic xf_t read_source(src_t src, xf_t regs[NumRegs]);
    if (src < SrcConst) return regs[RegWidth'(src)];
    if (src == SrcOne) return XfOne;
    if (src == SrcSixth) return XfSixth;
    return XfZero;
  endfunction

  // UNITS
  logic     flip_q;
  logic     negative_q;

  logic     mul_valid;
  reg_idx_t mul_dst;
  xf_t      mul_result;

  ovf_meas_xmul u_mul (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (uop.mul_en),
      .a_i     (read_source(uop.mul_a, rf_q)),
      .b_i     (read_source(uop.mul_b, rf_q)),
      .negate_i(uop.mul_neg),
      .dst_i   (uop.mul_dst),
      .valid_o (mul_valid),
      .dst_o   (mul_dst),
      .result_o(mul_result)
  );

  logic     add_valid;
  reg_idx_t add_dst;
  xf_t      add_result;

  ovf_meas_xadd u_add (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (uop.add_en),
      .a_i       (read_source(uop.add_a, rf_q)),
      .b_i       (read_source(uop.add_b, rf_q)),
      .negate_b_i(uop.add_sub ^ (uop.add_flip & flip_q)),
      .half_b_i  (uop.add_half),
      .dst_i     (uop.add_dst),
      .valid_o   (add_valid),
      .dst_o     (add_dst),
      .result_o  (add_result)
  );

  logic     recip_busy;
  logic     recip_valid;
  reg_idx_t recip_dst;
  xf_t      recip_result;

  ovf_meas_recip u_recip (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (uop.recip_en),
      .x_i       (read_source(uop.recip_src, rf_q)),
      .rsqrt_i   (uop.recip_rsqrt),
      .dst_i     (uop.recip_dst),
      .root_en_i (uop.recip_root_en),
      .root_dst_i(uop.recip_root_dst),
      .busy_o    (recip_busy),
      .valid_o   (recip_valid),
      .dst_o     (recip_dst),
      .result_o  (recip_result)
  );

  logic oct_valid;
  xf_t  oct_minor;
  xf_t  oct_major;
  xf_t  oct_table_cos;
  xf_t  oct_table_sin;
  xf_t  oct_table_angle;
  xf_t  oct_base;
  logic oct_flip;
  logic oct_negative;

  ovf_meas_octant u_octant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (uop.oct_en),
      .cos_i        (read_source(uop.oct_cos, rf_q)),
      .sin_i        (read_source(uop.oct_sin, rf_q)),
      .origin_i     (rf_q[RegPx].zero && rf_q[RegPy].zero),
      .x_negative_i (rf_q[RegPx].sign),
      .y_negative_i (rf_q[RegPy].sign),
      .valid_o      (oct_valid),
      .minor_o      (oct_minor),
      .major_o      (oct_major),
      .table_cos_o  (oct_table_cos),
      .table_sin_o  (oct_table_sin),
      .table_angle_o(oct_table_angle),
      .base_o       (oct_base),
      .flip_o       (oct_flip),
      .negative_o   (oct_negative)
  );

  logic red_valid;
  xf_t  red_offset;
  xf_t  red_cos_d_coef;
  xf_t  red_sin_d_coef;
  xf_t  red_sin_cos_coef;
  xf_t  red_sin_sin_coef;

  ovf_meas_reduce u_reduce (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (uop.red_en),
      .x_i           (operand_q),
      .valid_o       (red_valid),
      .offset_o      (red_offset),
      .cos_d_coef_o  (red_cos_d_coef),
      .sin_d_coef_o  (red_sin_d_coef),
      .sin_cos_coef_o(red_sin_cos_coef),
      .sin_sin_coef_o(red_sin_sin_coef)
  );

  xf_t        pack_value;
  logic       pack_valid;
  logic [3:0] pack_word;
  f32_t       pack_result;

  always_comb begin
    pack_value      = read_source(uop.pack_src, rf_q);
    pack_value.sign = pack_value.sign ^ (uop.pack_flip & negative_q);
  end

  ovf_meas_pack u_pack (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (uop.pack_en),
      .value_i (pack_value),
      .word_i  (uop.pack_word),
      .valid_o (pack_valid),
      .word_o  (pack_word),
      .result_o(pack_result)
  );

  // WRITE BACK
  always_ff @(posedge clk_i) begin
    if (accept) begin
      rf_q[RegPx] <= xf_from_f32(req_i.operand[0]);
      rf_q[RegPy] <= xf_from_f32(req_i.operand[1]);
      rf_q[RegVx] <= xf_from_f32(req_i.operand[2]);
      rf_q[RegVy] <= xf_from_f32(req_i.operand[3]);
      rf_q[RegEx] <= xf_from_f32(ctx.ex);
      rf_q[RegEy] <= xf_from_f32(ctx.ey);
    end
    if (mul_valid) rf_q[mul_dst] <= mul_result;
    if (add_valid) rf_q[add_dst] <= add_result;
    if (recip_valid) rf_q[recip_dst] <= recip_result;
    if (oct_valid) begin
      rf_q[RegOctA]     <= oct_minor;
      rf_q[RegOctB]     <= oct_major;
      rf_q[RegOctCos]   <= oct_table_cos;
      rf_q[RegOctSin]   <= oct_table_sin;
      rf_q[RegOctAngle] <= oct_table_angle;
      rf_q[RegOctBase]  <= oct_base;
    end
    if (red_valid) begin
      rf_q[RegRedD] <= red_offset;
      rf_q[RegRedP] <= red_cos_d_coef;
      rf_q[RegRedQ] <= red_sin_d_coef;
      rf_q[RegRedR] <= red_sin_cos_coef;
      rf_q[RegRedT] <= red_sin_sin_coef;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_q     <= 1'b0;
      negative_q <= 1'b0;
    end else if (oct_valid) begin
      flip_q     <= oct_flip;
      negative_q <= oct_negative;
    end
  end

  // RESPONSE
  ovf_meas_rsp_t rsp_q;
  logic          rsp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q       <= '0;
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= uop.done;
      if (accept) begin
        rsp_q <= '0;
      end
      if (pack_valid) begin
        rsp_q.result[pack_word] <= override_q ? F32CanonicalNan : pack_result;
      end
      if (uop.done) begin
        rsp_q.flag <= (func_q == MeasModel) ? f32_less(rsp_q.result[MeasOutRange], r_min_q) :
            override_flag_q;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  // RESIDUALS
  ovf_meas_residual u_residual (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(res_req_valid_i),
      .req_i  (res_req_i),
      .valid_o(res_valid_o),
      .res_o  (res_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (MeasModelLatency <= MaxModelLatency);
    assert (MeasRsqrtLatency <= MaxRsqrtLatency);
    assert (MeasRecipLatency <= MaxRecipLatency);
    assert (MeasSincosLatency <= MaxSincosLatency);
  end

  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));
  a_model_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && req_i.func == MeasModel |-> ##(MeasModelLatency) rsp_valid_o);
  a_rsqrt_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && req_i.func == MeasRsqrt |-> ##(MeasRsqrtLatency) rsp_valid_o);
  a_recip_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && req_i.func == MeasRecip |-> ##(MeasRecipLatency) rsp_valid_o);
  a_sqrt_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && req_i.func == MeasSqrt |-> ##(MeasSqrtLatency) rsp_valid_o);
  a_sincos_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && req_i.func == MeasSincos |-> ##(MeasSincosLatency) rsp_valid_o);
  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> !busy_q || $past(accept));
  a_recip_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) uop.recip_en |-> !recip_busy);
  a_single_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(mul_valid && add_valid && mul_dst == add_dst) &&
      !(mul_valid && recip_valid && mul_dst == recip_dst) &&
      !(add_valid && recip_valid && add_dst == recip_dst));
  a_known_func :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> req_i.func inside {MeasModel, MeasRsqrt, MeasRecip, MeasSqrt, MeasSincos});
`endif

endmodule
