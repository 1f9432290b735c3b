// Reciprocal, reciprocal square root and square root by table and series.
module ovf_meas_recip
  import ovf_meas_pkg::*;
  import ovf_meas_table_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     valid_i,
    input  xf_t      x_i,
    input  logic     rsqrt_i,
    input  reg_idx_t dst_i,
    input  logic     root_en_i,
    input  reg_idx_t root_dst_i,
    output logic     busy_o,
    output logic     valid_o,
    output reg_idx_t dst_o,
    output xf_t      result_o
);

  // Signed fixed point with FracBits fraction bits
  localparam int unsigned FracBits = 36;
  localparam int unsigned FixWidth = 40;
  localparam int unsigned SplitBits = 20;
  localparam int unsigned PartWidth = FixWidth + SplitBits;
  localparam int unsigned ProdWidth = 2 * FixWidth;
  localparam int unsigned SeedBits = 12;
  localparam int unsigned StepWidth = 4;

  typedef logic signed [FixWidth-1:0] fix_t;

  localparam fix_t FixOne = fix_t'(1) <<< FracBits;
  localparam fix_t FixThreeEighths = fix_t'(3) <<< (FracBits - 3);

  typedef enum logic [StepWidth-1:0] {
    StepIdle    = 4'd0,
    StepSeed    = 4'd1,
    StepSeedEnd = 4'd2,
    StepSquare  = 4'd3,
    StepSqEnd   = 4'd4,
    StepCubic   = 4'd5,
    StepCubEnd  = 4'd6,
    StepScale   = 4'd7,
    StepScEnd   = 4'd8,
    StepRecip   = 4'd9,
    StepRoot    = 4'd10,
    StepRootOut = 4'd11
  } step_e;

  // SEED
  logic                   odd_exp;
  logic    [XfManWidth:0] man_scaled;
  logic    [         7:0] recip_index;
  logic    [         7:0] rsqrt_index;
  logic    [  SeedBits:0] seed;
  logic    [2*SeedBits:0] seed_square;
  xf_exp_t                exp_even;
  logic                   special;
  xf_t                    special_value;
  xf_t                    special_root;

  always_comb begin
    odd_exp       = x_i.exp[0];
    man_scaled    = (rsqrt_i && odd_exp) ? {x_i.man, 1'b0} : {1'b0, x_i.man};
    exp_even      = x_i.exp - xf_exp_t'(odd_exp);
    recip_index   = x_i.man[XfManWidth-2-:8];
    rsqrt_index   = {odd_exp, x_i.man[XfManWidth-2-:7]};
    seed          = rsqrt_i ? rsqrt_seed(rsqrt_index) : recip_seed(recip_index);
    seed_square   = rsqrt_seed_square(rsqrt_index);

    special       = 1'b1;
    special_value = '0;
    special_root  = '0;
    if (x_i.nan || (rsqrt_i && x_i.sign && !x_i.zero)) begin
      special_value.nan = 1'b1;
      special_root.nan  = 1'b1;
    end else if (x_i.zero) begin
      special_value.infinite  = 1'b1;
      special_value.sign = x_i.sign;
      special_root       = x_i;
    end else if (x_i.infinite) begin
      special_value.zero = 1'b1;
      special_value.sign = x_i.sign;
      special_root       = x_i;
    end else begin
      special = 1'b0;
    end
  end

  step_e    step_q;
  fix_t     man_q;
  fix_t     seed_q;
  fix_t     target_q;
  xf_exp_t  base_exp_q;
  logic     sign_q;
  logic     rsqrt_q;
  logic     special_q;
  xf_t      special_value_q;
  xf_t      special_root_q;
  reg_idx_t dst_q;
  logic     root_en_q;
  reg_idx_t root_dst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q    <= StepIdle;
      root_en_q <= 1'b0;
    end else if (valid_i) begin
      step_q    <= StepSeed;
      root_en_q <= root_en_i && rsqrt_i;
    end else if (step_q == StepRootOut || (step_q == StepRecip && !root_en_q)) begin
      step_q <= StepIdle;
    end else if (step_q != StepIdle) begin
      step_q <= step_e'(step_q + 1'b1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      man_q <= fix_t'(man_scaled) <<< (FracBits - (XfManWidth - 1));
      seed_q <= fix_t'(seed) <<< (FracBits - SeedBits);
      target_q        <= rsqrt_i ? fix_t'(seed_square) <<< (FracBits - 2 * SeedBits)
                                 : fix_t'(seed) <<< (FracBits - SeedBits);
      base_exp_q <= rsqrt_i ? -(exp_even >>> 1) : -x_i.exp;
      sign_q <= x_i.sign;
      rsqrt_q <= rsqrt_i;
      special_q <= special;
      special_value_q <= special_value;
      special_root_q <= special_root;
      dst_q <= dst_i;
      root_dst_q <= root_dst_i;
    end
  end

  // SHARED MULTIPLIER
  fix_t                        mul_a;
  fix_t                        mul_b;
  logic signed [PartWidth-1:0] part_low_q;
  logic signed [PartWidth-1:0] part_high_q;
  logic signed [ProdWidth-1:0] product_full;
  fix_t                        product;
  fix_t                        error_q;
  fix_t                        cubic_coef_q;
  fix_t                        square_q;
  fix_t                        series_q;
  fix_t                        value_q;
  fix_t                        root_q;

  always_comb begin
    case (step_q)
      StepSquare: begin
        mul_a = error_q;
        mul_b = error_q;
      end
      StepCubic: begin
        mul_a = square_q;
        mul_b = cubic_coef_q;
      end
      StepScale: begin
        mul_a = seed_q;
        mul_b = series_q;
      end
      StepRecip: begin
        mul_a = man_q;
        mul_b = value_q;
      end
      default: begin
        mul_a = man_q;
        mul_b = target_q;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    part_low_q  <= mul_a * $signed({1'b0, mul_b[SplitBits-1:0]});
    part_high_q <= mul_a * $signed(mul_b[FixWidth-1:SplitBits]);
  end

  assign product_full = (ProdWidth'(part_high_q) <<< SplitBits) + ProdWidth'(part_low_q);
  assign product      = fix_t'(product_full >>> FracBits);

  // SERIES
  // recip: 1/(1-e) = 1 + e + e^2 (1 + e), rsqrt: (1-e)^-1/2 = 1 + e/2 + e^2 (3/8 + 5e/16)
  always_ff @(posedge clk_i) begin
    case (step_q)
      StepSeedEnd: error_q <= FixOne - product;
      StepSquare: begin
        cubic_coef_q <= rsqrt_q ? FixThreeEighths + (error_q >>> 2) + (error_q >>> 4)
                                : FixOne + error_q;
      end
      StepSqEnd: square_q <= product;
      StepCubEnd: series_q <= FixOne + (rsqrt_q ? (error_q >>> 1) : error_q) + product;
      StepScEnd: value_q <= product;
      StepRoot: root_q <= product;
      default: ;
    endcase
  end

  // NORMALIZE
  xf_t value_xf;
  xf_t root_xf;

  always_comb begin
    value_xf      = '0;
    value_xf.sign = sign_q;
    if (value_q[FracBits]) begin
      value_xf.man = value_q[FracBits-:XfManWidth];
      value_xf.exp = base_exp_q;
    end else begin
      value_xf.man = value_q[FracBits-1-:XfManWidth];
      value_xf.exp = base_exp_q - xf_exp_t'(1);
    end
    if (special_q) value_xf = special_value_q;

    root_xf = '0;
    if (root_q[FracBits+1]) begin
      root_xf.man = root_q[FracBits+1-:XfManWidth];
      root_xf.exp = -base_exp_q + xf_exp_t'(1);
    end else if (root_q[FracBits]) begin
      root_xf.man = root_q[FracBits-:XfManWidth];
      root_xf.exp = -base_exp_q;
    end else begin
      root_xf.man = root_q[FracBits-1-:XfManWidth];
      root_xf.exp = -base_exp_q - xf_exp_t'(1);
    end
    if (special_q) root_xf = special_root_q;
  end

  assign busy_o   = step_q != StepIdle;
  assign valid_o  = step_q == StepRecip || step_q == StepRootOut;
  assign dst_o    = step_q == StepRootOut ? root_dst_q : dst_q;
  assign result_o = step_q == StepRootOut ? root_xf : value_xf;

endmodule
