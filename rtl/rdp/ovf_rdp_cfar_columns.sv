// Running column sums of the lagging and leading range windows of the CFAR, one role_cell pair a step.
module ovf_rdp_cfar_columns
  import ovf_rdp_pkg::*;
#(
  parameter  ovf_rdp_cfg_t Cfg      = RdpDefaultCfg,
  localparam int unsigned  Pairs    = Cfg.MaxDopplerFft / 2,
  localparam int unsigned  PairBits = $clog2(Pairs),
  localparam int unsigned  SumWidth = PowerWidth + $clog2(MaxTrainRange),
  localparam int unsigned  Roles    = 6
) (
  input  logic                                 clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                 rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                 clear_i,
  // step, in the cycle of the ring read
  input  logic                                 step_i,
  input  logic                                 step_first_row_i,   // sums start from zero
  input  logic                                 step_emit_i,        // a CUT row inside the map
  input  logic [SizeWidth-1:0]                 step_row_i,
  input  logic [ PairBits-1:0]                 step_pair_i,
  input  logic [    Roles-1:0]                 step_use_i,         // role rows inside the map
  input  logic                                 step_lower_used_i,
  input  logic                                 step_upper_used_i,
  // ring data of the step, two cycles later
  input  logic [    Roles-1:0][          63:0] ring_data_i,
  // role_cell pair, three cycles after the step
  output logic                                 pair_valid_o,
  output logic [SizeWidth-1:0]                 pair_row_o,
  output logic [ PairBits-1:0]                 pair_index_o,
  output logic [          1:0][  SumWidth-1:0] pair_lower_o,
  output logic [          1:0][  SumWidth-1:0] pair_upper_o,
  output logic [          1:0][PowerWidth-1:0] pair_above_o,       // row r-1
  output logic [          1:0][PowerWidth-1:0] pair_below_o,       // row r+1
  output logic                                 pair_above_used_o,
  output logic                                 pair_below_used_o,
  output logic                                 pair_lower_used_o,
  output logic                                 pair_upper_used_o
);

  // Ring read roles
  localparam int unsigned LowerLeave = 0;  // row r-Gr-Tr-1
  localparam int unsigned LowerEnter = 1;  // row r-Gr-1
  localparam int unsigned Above = 2;  // row r-1
  localparam int unsigned Below = 3;  // row r+1
  localparam int unsigned UpperLeave = 4;  // row r+Gr
  localparam int unsigned UpperEnter = 5;  // row r+Gr+Tr

  localparam int unsigned WordWidth = 4 * SumWidth;

  typedef struct packed {
    logic                 first_row;
    logic                 emit;
    logic [SizeWidth-1:0] row;
    logic [PairBits-1:0]  pair;
    logic [Roles-1:0]     use_row;
    logic                 lower_used;
    logic                 upper_used;
  } step_t;

  // STEP PIPELINE
  logic  [2:0] valid_q;
  step_t       step_q  [3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], step_i};
    end
  end

  always_ff @(posedge clk_i) begin
    step_q[0] <= '{
      first_row: step_first_row_i,
      emit: step_emit_i,
      row: step_row_i,
      pair: step_pair_i,
      use_row: step_use_i,
      lower_used: step_lower_used_i,
      upper_used: step_upper_used_i
    };
    step_q[1] <= step_q[0];
    step_q[2] <= step_q[1];
  end

  // SUMS RAM
  // Read in the step cycle and written back three cycles later. A pair is
  // read again only a row later, at least eight steps on.
  logic [WordWidth-1:0] sums_rdata;
  logic [WordWidth-1:0] sums_q;
  logic [WordWidth-1:0] sums_wdata;

  ovf_sram_2p #(
    .Depth(Pairs),
    .Width(WordWidth)
  ) u_sums (
    .clk_i    (clk_i),
    .wr_en_i  (valid_q[2]),
    .wr_addr_i(step_q[2].pair),
    .wr_data_i(sums_wdata),
    .wr_mask_i('1),
    .rd_en_i  (step_i),
    .rd_addr_i(step_pair_i),
    .rd_data_o(sums_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      sums_q <= sums_rdata;
    end
  end

  // UPDATE
  logic [Roles-1:0][         1:0][PowerWidth-1:0] role_cell;
  logic [      1:0][SumWidth-1:0]                 lower_old;
  logic [      1:0][SumWidth-1:0]                 upper_old;
  logic [      1:0][  SumWidth:0]                 lower_new;
  logic [      1:0][  SumWidth:0]                 upper_new;

  for (genvar role = 0; role < Roles; role++) begin : g_cell
    for (genvar half = 0; half < 2; half++) begin : g_half
      assign role_cell[role][half] = step_q[1].use_row[role]
                              ? ring_data_i[role][half*PowerWidth+:PowerWidth] : '0;
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_update
    assign lower_old[half] = step_q[1].first_row ? '0 : sums_q[half*SumWidth+:SumWidth];
    assign upper_old[half] = step_q[1].first_row ? '0 : sums_q[(2+half)*SumWidth+:SumWidth];
    assign lower_new[half] = {1'b0, lower_old[half]}
                           + (SumWidth + 1)'(role_cell[LowerEnter][half])
                           - (SumWidth + 1)'(role_cell[LowerLeave][half]);
    assign upper_new[half] = {1'b0, upper_old[half]}
                           + (SumWidth + 1)'(role_cell[UpperEnter][half])
                           - (SumWidth + 1)'(role_cell[UpperLeave][half]);
  end

  logic [1:0][  SumWidth-1:0] lower_q;
  logic [1:0][  SumWidth-1:0] upper_q;
  logic [1:0][PowerWidth-1:0] above_q;
  logic [1:0][PowerWidth-1:0] below_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int half = 0; half < 2; half++) begin
        lower_q[half] <= lower_new[half][SumWidth-1:0];
        upper_q[half] <= upper_new[half][SumWidth-1:0];
      end
      above_q <= role_cell[Above];
      below_q <= role_cell[Below];
    end
  end

  assign sums_wdata        = {upper_q, lower_q};

  // CELL PAIR
  assign pair_valid_o      = valid_q[2] && step_q[2].emit;
  assign pair_row_o        = step_q[2].row;
  assign pair_index_o      = step_q[2].pair;
  assign pair_lower_o      = lower_q;
  assign pair_upper_o      = upper_q;
  assign pair_above_o      = above_q;
  assign pair_below_o      = below_q;
  assign pair_above_used_o = step_q[2].use_row[Above];
  assign pair_below_used_o = step_q[2].use_row[Below];
  assign pair_lower_used_o = step_q[2].lower_used;
  assign pair_upper_used_o = step_q[2].upper_used;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_step_spacing :
  assert property (step_i |=> !step_i);
  a_sums_in_range :
  assert property (valid_q[1] |-> !lower_new[0][SumWidth] && !lower_new[1][SumWidth]
                                  && !upper_new[0][SumWidth] && !upper_new[1][SumWidth]);
  a_sums_known :
  assert property (valid_q[2] |-> !$isunknown(sums_wdata));
`endif

endmodule
