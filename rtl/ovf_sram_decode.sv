// Row enables and macro address of one port of a RAM tiled in macros.
module ovf_sram_decode #(
  parameter  int unsigned Depth         = 256,
  parameter  int unsigned MacroDepth    = 256,
  parameter  int unsigned AddrBits      = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned DepthTiles    = ovf_sram_pkg::tiles(Depth, MacroDepth),
  localparam int unsigned SelectBits    = ovf_sram_pkg::select_bits(DepthTiles),
  localparam int unsigned MacroAddrBits = $clog2(MacroDepth)
) (
  input  logic                     en_i,
  input  logic [     AddrBits-1:0] addr_i,
  output logic [   DepthTiles-1:0] row_en_o,
  output logic [   SelectBits-1:0] select_o,
  output logic [MacroAddrBits-1:0] macro_addr_o
);

  localparam int unsigned WideAddrBits = MacroAddrBits + SelectBits;

  logic [WideAddrBits-1:0] wide_addr;

  assign wide_addr    = WideAddrBits'(addr_i);
  assign select_o     = wide_addr[WideAddrBits-1:MacroAddrBits];
  assign macro_addr_o = wide_addr[MacroAddrBits-1:0];

  for (genvar row = 0; row < DepthTiles; row++) begin : g_row
    assign row_en_o[row] = en_i && (select_o == SelectBits'(row));
  end

endmodule
