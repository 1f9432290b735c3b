// Two-port RAM, one write port and one read port, with a bit write mask.
module ovf_sram_2p #(
  parameter int unsigned Depth    = 256,
  parameter int unsigned Width    = 32,
  parameter bit          OutReg   = 1'b0,  // read data one cycle later, from flops
  // Simulation keeps every array in flops and leaves this unread
  /* verilator lint_off UNUSEDPARAM */
  parameter bit          Macro    = 1'b0,  // a macro even at or below FlopBits
  /* verilator lint_on UNUSEDPARAM */
  parameter int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                clk_i,
  input  logic                wr_en_i,
  input  logic [AddrBits-1:0] wr_addr_i,
  input  logic [   Width-1:0] wr_data_i,
  input  logic [   Width-1:0] wr_mask_i,  // per bit, 1 writes
  input  logic                rd_en_i,
  input  logic [AddrBits-1:0] rd_addr_i,
  output logic [   Width-1:0] rd_data_o   // holds until the next read
);

`ifdef SYNTHESIS
  localparam bit UseMacro = Macro || (Depth * Width > ovf_sram_pkg::FlopBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef SYNTHESIS
    // IHP SG13G2 MACRO TILES
    localparam int unsigned MacroWidth = (Width <= 16) ? 16 : 32;
    localparam int unsigned MacroDepth = (Depth <= 256) ? 256 : (Depth <= 512) ? 512 : 1024;
    localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
    localparam int unsigned WidthTiles = ovf_sram_pkg::tiles(Width, MacroWidth);
    localparam int unsigned DepthTiles = ovf_sram_pkg::tiles(Depth, MacroDepth);

    logic [   DepthTiles-1:0] wr_enable;
    logic [   DepthTiles-1:0] rd_enable;
    logic [MacroAddrBits-1:0] wr_addr;
    logic [MacroAddrBits-1:0] rd_addr;
    logic [   MacroWidth-1:0] wdata [WidthTiles];
    logic [   MacroWidth-1:0] wmask [WidthTiles];
    logic [   MacroWidth-1:0] rdata [DepthTiles][WidthTiles];

    ovf_sram_decode #(
      .Depth      (Depth),
      .MacroDepth (MacroDepth),
      .AddrBits   (AddrBits)
    ) u_wr_decode (
      .en_i         (wr_en_i),
      .addr_i       (wr_addr_i),
      .row_en_o     (wr_enable),
      .select_o     (),
      .macro_addr_o (wr_addr)
    );

    // The tiles decode the read port and split the write data
    ovf_sram_tiles #(
      .Depth      (Depth),
      .Width      (Width),
      .MacroDepth (MacroDepth),
      .MacroWidth (MacroWidth),
      .OutReg     (OutReg),
      .AddrBits   (AddrBits)
    ) u_tiles (
      .clk_i        (clk_i),
      .en_i         (rd_en_i),
      .rd_i         (rd_en_i),
      .addr_i       (rd_addr_i),
      .wdata_i      (wr_data_i),
      .wmask_i      (wr_mask_i),
      .rdata_o      (rd_data_o),
      .row_en_o     (rd_enable),
      .macro_addr_o (rd_addr),
      .tile_wdata_o (wdata),
      .tile_wmask_o (wmask),
      .tile_rdata_i (rdata)
    );

    for (genvar row = 0; row < DepthTiles; row++) begin : g_row
      for (genvar column = 0; column < WidthTiles; column++) begin : g_column
        logic [MacroWidth-1:0] unused_rdata;

        // Port A writes and port B reads
        `define OVF_SRAM_2P_MACRO(NAME) \
        NAME u_macro ( \
          .A_CLK       (clk_i), \
          .A_MEN       (wr_enable[row]), \
          .A_WEN       (wr_enable[row]), \
          .A_REN       (1'b0), \
          .A_ADDR      (wr_addr), \
          .A_DIN       (wdata[column]), \
          .A_DLY       (1'b1), \
          .A_DOUT      (unused_rdata), \
          .A_BM        (wmask[column]), \
          .A_BIST_CLK  (1'b0), \
          .A_BIST_EN   (1'b0), \
          .A_BIST_MEN  (1'b0), \
          .A_BIST_WEN  (1'b0), \
          .A_BIST_REN  (1'b0), \
          .A_BIST_ADDR ('0), \
          .A_BIST_DIN  ('0), \
          .A_BIST_BM   ('0), \
          .B_CLK       (clk_i), \
          .B_MEN       (rd_enable[row]), \
          .B_WEN       (1'b0), \
          .B_REN       (rd_enable[row]), \
          .B_ADDR      (rd_addr), \
          .B_DIN       ('0), \
          .B_DLY       (1'b1), \
          .B_DOUT      (rdata[row][column]), \
          .B_BM        ('0), \
          .B_BIST_CLK  (1'b0), \
          .B_BIST_EN   (1'b0), \
          .B_BIST_MEN  (1'b0), \
          .B_BIST_WEN  (1'b0), \
          .B_BIST_REN  (1'b0), \
          .B_BIST_ADDR ('0), \
          .B_BIST_DIN  ('0), \
          .B_BIST_BM   ('0) \
        );

        if (MacroWidth == 16 && MacroDepth == 256) begin : g_256x16
          `OVF_SRAM_2P_MACRO(RM_IHPSG13_2P_256x16_c2_bm_bist)
        end else if (MacroWidth == 16 && MacroDepth == 512) begin : g_512x16
          `OVF_SRAM_2P_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist)
        end else if (MacroWidth == 16) begin : g_1024x16
          `OVF_SRAM_2P_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist)
        end else if (MacroDepth == 256) begin : g_256x32
          `OVF_SRAM_2P_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist)
        end else if (MacroDepth == 512) begin : g_512x32
          `OVF_SRAM_2P_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist)
        end else begin : g_1024x32
          `OVF_SRAM_2P_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
        end

        `undef OVF_SRAM_2P_MACRO
      end
    end
`endif
  end else begin : g_array
    // BEHAVIOURAL ARRAY
    // A read of the word written in the same cycle returns X, as the macro
    // gives no defined value for it.
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
    end

    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
`ifndef SYNTHESIS
        if (wr_en_i && wr_addr_i == rd_addr_i) begin
          rdata_q <= 'x;
        end else begin
          rdata_q <= mem_q[rd_addr_i];
        end
`else
        rdata_q <= mem_q[rd_addr_i];
`endif
      end
    end

    if (OutReg) begin : g_out_reg
      always_ff @(posedge clk_i) begin
        rd_data_o <= rdata_q;
      end
    end else begin : g_direct
      assign rd_data_o = rdata_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Depth < (1 << AddrBits)) begin : g_addr_check
    a_wr_addr_range :
    assert property (@(posedge clk_i) wr_en_i |-> wr_addr_i < AddrBits'(Depth));
    a_rd_addr_range :
    assert property (@(posedge clk_i) rd_en_i |-> rd_addr_i < AddrBits'(Depth));
  end
  a_en_known :
  assert property (@(posedge clk_i) !$isunknown({wr_en_i, rd_en_i}));
`endif

endmodule
