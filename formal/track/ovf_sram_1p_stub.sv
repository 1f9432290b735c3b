// Track memory without contents, for the track proof.
module ovf_sram_1p #(
  parameter int unsigned Depth    = 256,
  parameter int unsigned Width    = 64,
  parameter bit          OutReg   = 1'b0,
  parameter int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
  // The proof reads the request pins from above
  input  logic                clk_i,
  input  logic                req_i,
  input  logic                we_i,
  input  logic [AddrBits-1:0] addr_i,
  input  logic [   Width-1:0] wdata_i,
  input  logic [   Width-1:0] wmask_i,
  output logic [   Width-1:0] rdata_o
);

  // Read data is a free input of the harness in every cycle, so the proof
  // holds for any contents and any read latency of the macros.
  assign rdata_o = Width'(ovf_track_mgr_fv.ram_rdata_i);

endmodule
