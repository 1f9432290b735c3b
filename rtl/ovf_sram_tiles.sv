// Depth decode, column split and read data multiplexer of a RAM tiled in macros.
module ovf_sram_tiles #(
  parameter  int unsigned Depth         = 256,
  parameter  int unsigned Width         = 64,
  parameter  int unsigned MacroDepth    = 256,
  parameter  int unsigned MacroWidth    = 64,
  parameter  bit          OutReg        = 1'b0,  // read data one cycle later, from flops
  parameter  int unsigned AddrBits      = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned DepthTiles    = ovf_sram_pkg::tiles(Depth, MacroDepth),
  localparam int unsigned WidthTiles    = ovf_sram_pkg::tiles(Width, MacroWidth),
  localparam int unsigned MacroAddrBits = $clog2(MacroDepth)
) (
  input  logic                     clk_i,
  input  logic                     en_i,  // read or write
  input  logic                     rd_i,
  input  logic [     AddrBits-1:0] addr_i,
  input  logic [        Width-1:0] wdata_i,
  input  logic [        Width-1:0] wmask_i,
  output logic [        Width-1:0] rdata_o,  // holds until the next read
  output logic [   DepthTiles-1:0] row_en_o,
  output logic [MacroAddrBits-1:0] macro_addr_o,
  output logic [   MacroWidth-1:0] tile_wdata_o [WidthTiles],
  output logic [   MacroWidth-1:0] tile_wmask_o [WidthTiles],
  input  logic [   MacroWidth-1:0] tile_rdata_i [DepthTiles][WidthTiles]
);

  localparam int unsigned SelectBits = ovf_sram_pkg::select_bits(DepthTiles);
  localparam int unsigned RowWidth = WidthTiles * MacroWidth;

  // DEPTH DECODE
  logic [SelectBits-1:0] select;

  ovf_sram_decode #(
    .Depth      (Depth),
    .MacroDepth (MacroDepth),
    .AddrBits   (AddrBits)
  ) u_decode (
    .en_i         (en_i),
    .addr_i       (addr_i),
    .row_en_o     (row_en_o),
    .select_o     (select),
    .macro_addr_o (macro_addr_o)
  );

  // COLUMNS
  logic [RowWidth-1:0] wide_wdata;
  logic [RowWidth-1:0] wide_wmask;
  logic [RowWidth-1:0] row_rdata  [DepthTiles];

  assign wide_wdata = RowWidth'(wdata_i);
  assign wide_wmask = RowWidth'(wmask_i);

  for (genvar column = 0; column < WidthTiles; column++) begin : g_column
    assign tile_wdata_o[column] = wide_wdata[column*MacroWidth+:MacroWidth];
    assign tile_wmask_o[column] = wide_wmask[column*MacroWidth+:MacroWidth];

    for (genvar row = 0; row < DepthTiles; row++) begin : g_row
      assign row_rdata[row][column*MacroWidth+:MacroWidth] = tile_rdata_i[row][column];
    end
  end

  // READ MUX
  logic [SelectBits-1:0] select_q;

  // The mux follows the row of the last read
  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      select_q <= select;
    end
  end

  if (OutReg) begin : g_out_reg
    // Flops behind every row, so the long macro access ends at a flop and
    // the depth mux runs in the next cycle. They load every cycle, as the
    // macro output holds until its next read.
    logic [  RowWidth-1:0] row_rdata_q [DepthTiles];
    logic [SelectBits-1:0] select_out_q;

    always_ff @(posedge clk_i) begin
      row_rdata_q  <= row_rdata;
      select_out_q <= select_q;
    end

    assign rdata_o = row_rdata_q[select_out_q][Width-1:0];
  end else begin : g_direct
    assign rdata_o = row_rdata[select_q][Width-1:0];
  end

endmodule
