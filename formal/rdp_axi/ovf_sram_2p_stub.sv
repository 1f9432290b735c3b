// Read buffer without contents, for the AXI manager proofs.
module ovf_sram_2p #(
  parameter int unsigned Depth    = 256,
  parameter int unsigned Width    = 32,
  parameter int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                clk_i,
  input  logic                wr_en_i,
  input  logic [AddrBits-1:0] wr_addr_i,
  input  logic [   Width-1:0] wr_data_i,
  input  logic [   Width-1:0] wr_mask_i,
  input  logic                rd_en_i,
  input  logic [AddrBits-1:0] rd_addr_i,
  output logic [   Width-1:0] rd_data_o
);

  // No property looks at read data
  assign rd_data_o = '0;

endmodule
