// Single-port RAM with a bit write mask and one or two cycles of read latency.
module ovf_sram_1p #(
  parameter int unsigned Depth    = 256,
  parameter int unsigned Width    = 64,
  parameter bit          OutReg   = 1'b0,  // read data one cycle later, from flops
  // Simulation keeps every array in flops and leaves this unread
  /* verilator lint_off UNUSEDPARAM */
  parameter bit          Macro    = 1'b0,  // a macro even at or below FlopBits
  /* verilator lint_on UNUSEDPARAM */
  parameter int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                clk_i,
  input  logic                req_i,
  input  logic                we_i,
  input  logic [AddrBits-1:0] addr_i,
  input  logic [   Width-1:0] wdata_i,
  input  logic [   Width-1:0] wmask_i,  // per bit, 1 writes
  output logic [   Width-1:0] rdata_o   // holds until the next read
);

`ifdef SYNTHESIS
  localparam bit UseMacro = Macro || (Depth * Width > ovf_sram_pkg::FlopBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef SYNTHESIS
    // IHP SG13G2 MACRO TILES
    localparam int unsigned MacroWidth = (Width <= 32) ? 32 : 64;
    localparam int unsigned MacroDepth =
        (MacroWidth == 64 && Depth <= 64)  ? 64 :
        (Depth <= 256)                     ? 256 :
        (Depth <= 512)                     ? 512 :
        (Depth <= 1024 || MacroWidth < 64) ? 1024 : 2048;
    localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
    localparam int unsigned WidthTiles = ovf_sram_pkg::tiles(Width, MacroWidth);
    localparam int unsigned DepthTiles = ovf_sram_pkg::tiles(Depth, MacroDepth);

    logic [   DepthTiles-1:0] enable;
    logic [MacroAddrBits-1:0] addr;
    logic [   MacroWidth-1:0] wdata [WidthTiles];
    logic [   MacroWidth-1:0] wmask [WidthTiles];
    logic [   MacroWidth-1:0] rdata [DepthTiles][WidthTiles];

    ovf_sram_tiles #(
      .Depth      (Depth),
      .Width      (Width),
      .MacroDepth (MacroDepth),
      .MacroWidth (MacroWidth),
      .OutReg     (OutReg),
      .AddrBits   (AddrBits)
    ) u_tiles (
      .clk_i        (clk_i),
      .en_i         (req_i),
      .rd_i         (req_i && !we_i),
      .addr_i       (addr_i),
      .wdata_i      (wdata_i),
      .wmask_i      (wmask_i),
      .rdata_o      (rdata_o),
      .row_en_o     (enable),
      .macro_addr_o (addr),
      .tile_wdata_o (wdata),
      .tile_wmask_o (wmask),
      .tile_rdata_i (rdata)
    );

    for (genvar row = 0; row < DepthTiles; row++) begin : g_row
      for (genvar column = 0; column < WidthTiles; column++) begin : g_column
        `define OVF_SRAM_1P_MACRO(NAME) \
        NAME u_macro ( \
          .A_CLK       (clk_i), \
          .A_MEN       (enable[row]), \
          .A_WEN       (we_i), \
          .A_REN       (!we_i), \
          .A_ADDR      (addr), \
          .A_DIN       (wdata[column]), \
          .A_DLY       (1'b1), \
          .A_DOUT      (rdata[row][column]), \
          .A_BM        (wmask[column]), \
          .A_BIST_CLK  (1'b0), \
          .A_BIST_EN   (1'b0), \
          .A_BIST_MEN  (1'b0), \
          .A_BIST_WEN  (1'b0), \
          .A_BIST_REN  (1'b0), \
          .A_BIST_ADDR ('0), \
          .A_BIST_DIN  ('0), \
          .A_BIST_BM   ('0) \
        );

        if (MacroWidth == 64 && MacroDepth == 64) begin : g_64x64
          `OVF_SRAM_1P_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
        end else if (MacroWidth == 64 && MacroDepth == 256) begin : g_256x64
          `OVF_SRAM_1P_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
        end else if (MacroWidth == 64 && MacroDepth == 512) begin : g_512x64
          `OVF_SRAM_1P_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
        end else if (MacroWidth == 64 && MacroDepth == 1024) begin : g_1024x64
          `OVF_SRAM_1P_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
        end else if (MacroWidth == 64) begin : g_2048x64
          `OVF_SRAM_1P_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
        end else if (MacroDepth == 256) begin : g_256x32
          `OVF_SRAM_1P_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
        end else if (MacroDepth == 512) begin : g_512x32
          `OVF_SRAM_1P_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
        end else begin : g_1024x32
          `OVF_SRAM_1P_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
        end

        `undef OVF_SRAM_1P_MACRO
      end
    end
`endif
  end else begin : g_array
    // BEHAVIOURAL ARRAY
    // Holds no reset, so words never written read X in simulation.
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= (mem_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    if (OutReg) begin : g_out_reg
      always_ff @(posedge clk_i) begin
        rdata_o <= rdata_q;
      end
    end else begin : g_direct
      assign rdata_o = rdata_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Depth < (1 << AddrBits)) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge clk_i) req_i |-> addr_i < AddrBits'(Depth));
  end
  a_req_known :
  assert property (@(posedge clk_i) !$isunknown(req_i));
`endif

endmodule
