// Ring of power map rows for the CFAR, one single-port bank of cell pairs per row slot.
module ovf_rdp_cfar_ring
  import ovf_rdp_pkg::*;
#(
  parameter  ovf_rdp_cfg_t Cfg      = RdpDefaultCfg,
  localparam int unsigned  Slots    = MaxRingRows,
  localparam int unsigned  SlotBits = $clog2(Slots),
  localparam int unsigned  Pairs    = Cfg.MaxDopplerFft / 2,
  localparam int unsigned  PairBits = $clog2(Pairs),
  localparam int unsigned  Roles    = 6
) (
  input  logic                              clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                              rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                              wr_i,
  input  logic [SlotBits-1:0]               wr_slot_i,
  input  logic [PairBits-1:0]               wr_pair_i,
  input  logic [        63:0]               wr_data_i,
  input  logic                              col_rd_i,
  input  logic [   Slots-1:0]               col_mask_i,
  input  logic [PairBits-1:0]               col_pair_i,
  input  logic [   Roles-1:0][SlotBits-1:0] col_slot_i,
  output logic [   Roles-1:0][        63:0] col_data_o,  // two cycles after col_rd_i
  input  logic                              dop_rd_i,
  input  logic [SlotBits-1:0]               dop_slot_i,
  input  logic [PairBits-1:0]               dop_pair_i,
  output logic [        63:0]               dop_data_o   // two cycles after dop_rd_i
);

  // BANK PORTS
  logic [Slots-1:0] wr_sel;
  logic [Slots-1:0] col_sel;
  logic [Slots-1:0] dop_sel;
  logic [     63:0] bank_data[Slots];

  for (genvar b = 0; b < Slots; b++) begin : g_bank
    logic                req;
    logic [PairBits-1:0] addr;

    assign wr_sel[b]  = wr_i && (wr_slot_i == SlotBits'(b));
    assign col_sel[b] = col_rd_i && col_mask_i[b];
    assign dop_sel[b] = dop_rd_i && (dop_slot_i == SlotBits'(b));
    assign req        = wr_sel[b] || col_sel[b] || dop_sel[b];
    assign addr       = wr_sel[b] ? wr_pair_i : col_sel[b] ? col_pair_i : dop_pair_i;

    ovf_sram_1p #(
      .Depth (Pairs),
      .Width (64),
      .OutReg(1'b1)
    ) u_bank (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (wr_sel[b]),
      .addr_i (addr),
      .wdata_i(wr_data_i),
      .wmask_i('1),
      .rdata_o(bank_data[b])
    );
  end

  // READ SELECT
  // The selects follow the data through the two cycles of read latency
  logic [   Roles-1:0][SlotBits-1:0] col_slot_q[2];
  logic [SlotBits-1:0]               dop_slot_q[2];

  always_ff @(posedge clk_i) begin
    col_slot_q[0] <= col_slot_i;
    col_slot_q[1] <= col_slot_q[0];
    dop_slot_q[0] <= dop_slot_i;
    dop_slot_q[1] <= dop_slot_q[0];
  end

  for (genvar role = 0; role < Roles; role++) begin : g_role
    assign col_data_o[role] = bank_data[col_slot_q[1][role]];
  end

  assign dop_data_o = bank_data[dop_slot_q[1]];

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_one_user_per_bank :
  assert property (((wr_sel & col_sel) | (wr_sel & dop_sel) | (col_sel & dop_sel)) == '0);
  a_slot_range :
  assert property (wr_i |-> wr_slot_i < SlotBits'(Slots));
  a_dop_slot_range :
  assert property (dop_rd_i |-> dop_slot_i < SlotBits'(Slots));
`endif

endmodule
