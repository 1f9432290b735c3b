// Unit testbench of the RAM wrappers against a word model, for several shapes.
module tb_sram;

  localparam int unsigned WatchdogCycles = 50_000;
  localparam int unsigned ErrorLines = 19;
  localparam int unsigned RandomCycles = 6000;
  localparam int unsigned Shapes1p = 6;
  localparam int unsigned Shapes2p = 3;
  localparam int unsigned MaxWidth = 128;

  // Shapes that map to tiled macros and to flops
  localparam int unsigned Depth1p[Shapes1p] = '{8192, 1024, 100, 64, 8192, 100};
  localparam int unsigned Width1p[Shapes1p] = '{128, 106, 7, 100, 128, 7};
  localparam bit OutReg1p[Shapes1p] = '{0, 0, 0, 0, 1, 1};
  localparam int unsigned Depth2p[Shapes2p] = '{1024, 512, 2000};
  localparam int unsigned Width2p[Shapes2p] = '{106, 16, 32};

  logic clk;

  // CLOCK, WATCHDOG AND ERRORS
  `include "ovf_tb_unit_common.svh"

  function automatic logic [MaxWidth-1:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  int reads_checked = 0;

  // SINGLE PORT
  for (genvar s = 0; s < Shapes1p; s++) begin : g_1p
    localparam int unsigned Depth = Depth1p[s];
    localparam int unsigned Width = Width1p[s];
    localparam int unsigned Bits = $clog2(Depth);
    localparam bit OutReg = OutReg1p[s];

    logic             req;
    logic             we;
    logic [ Bits-1:0] addr;
    logic [Width-1:0] wdata;
    logic [Width-1:0] wmask;
    logic [Width-1:0] rdata;

    ovf_sram_1p #(
      .Depth (Depth),
      .Width (Width),
      .OutReg(OutReg)
    ) u_ram (
      .clk_i  (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .wmask_i(wmask),
      .rdata_o(rdata)
    );

    // Written bits are kept as a mask and not as X in the model, because the
    // simulator builds with --x-assign unique turn an X into a random value.
    logic [Width-1:0] model        [int];
    logic [Width-1:0] written      [int];
    logic [Width-1:0] expected;
    bit               expect_valid;
    bit               pending;
    // Reads issued one and two cycles ago
    logic [Width-1:0] issued_expected[2];
    bit               issued_valid   [2];
    bit               issued_pending [2];

    initial begin
      req = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      wmask = '0;
      pending = 1'b0;
      expect_valid = 1'b0;
      issued_pending = '{default: 1'b0};
      issued_valid = '{default: 1'b0};
      for (int k = 0; k < int'(RandomCycles); k++) begin
        @(negedge clk);
        // The read of one cycle ago, or two with the output register, is due
        if (issued_pending[OutReg] && issued_valid[OutReg]
            && rdata !== issued_expected[OutReg]) begin
          fail($sformatf("1p shape %0d: read data %h, expected %h", s, rdata,
                         issued_expected[OutReg]));
        end
        if (issued_pending[OutReg]) reads_checked++;
        req = ($urandom_range(3) != 0);
        we = 1'($urandom_range(1));
        // Few addresses, so reads often find written words
        addr = Bits'(($urandom_range(1) != 0) ? $urandom_range(31) : $urandom_range(Depth - 1));
        wdata = Width'(random_word());
        wmask = ($urandom_range(1) != 0) ? '1 : Width'(random_word());
        pending = req && !we;
        if (req && we) begin
          automatic logic [Width-1:0] old = model.exists(int'(addr)) ? model[int'(addr)] : '0;
          automatic logic [Width-1:0] seen = written.exists(int'(addr)) ? written[int'(addr)] : '0;
          model[int'(addr)] = (old & ~wmask) | (wdata & wmask);
          written[int'(addr)] = seen | wmask;
        end else if (req) begin
          expect_valid = written.exists(int'(addr)) && &written[int'(addr)];
          if (expect_valid) expected = model[int'(addr)];
        end
        issued_pending[1]  = issued_pending[0];
        issued_valid[1]    = issued_valid[0];
        issued_expected[1] = issued_expected[0];
        issued_pending[0]  = pending;
        issued_valid[0]    = expect_valid;
        issued_expected[0] = expected;
      end
    end
  end

  // TWO PORT
  for (genvar s = 0; s < Shapes2p; s++) begin : g_2p
    localparam int unsigned Depth = Depth2p[s];
    localparam int unsigned Width = Width2p[s];
    localparam int unsigned Bits = $clog2(Depth);

    logic             wr_en;
    logic [ Bits-1:0] wr_addr;
    logic [Width-1:0] wr_data;
    logic [Width-1:0] wr_mask;
    logic             rd_en;
    logic [ Bits-1:0] rd_addr;
    logic [Width-1:0] rd_data;

    ovf_sram_2p #(
      .Depth(Depth),
      .Width(Width)
    ) u_ram (
      .clk_i    (clk),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .wr_mask_i(wr_mask),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
    );

    // Written bits are kept as a mask and not as X in the model, because the
    // simulator builds with --x-assign unique turn an X into a random value.
    logic [Width-1:0] model        [int];
    logic [Width-1:0] written      [int];
    logic [Width-1:0] expected;
    bit               expect_valid;
    bit               pending;

    initial begin
      wr_en = 1'b0;
      rd_en = 1'b0;
      wr_addr = '0;
      rd_addr = '0;
      wr_data = '0;
      wr_mask = '0;
      pending = 1'b0;
      expect_valid = 1'b0;
      for (int k = 0; k < int'(RandomCycles); k++) begin
        @(negedge clk);
        if (pending && expect_valid && rd_data !== expected) begin
          fail($sformatf("2p shape %0d: read data %h, expected %h", s, rd_data, expected));
        end
        if (pending) reads_checked++;
        wr_en   = 1'($urandom_range(1));
        rd_en   = 1'($urandom_range(1));
        wr_addr = Bits'(($urandom_range(1) != 0) ? $urandom_range(31) : $urandom_range(Depth - 1));
        rd_addr = Bits'(($urandom_range(1) != 0) ? $urandom_range(31) : $urandom_range(Depth - 1));
        // A read of the word written in the same cycle has no defined value
        if (wr_en && rd_en && wr_addr == rd_addr) rd_en = 1'b0;
        wr_data = Width'(random_word());
        wr_mask = ($urandom_range(1) != 0) ? '1 : Width'(random_word());
        pending = rd_en;
        if (rd_en) begin
          expect_valid = written.exists(int'(rd_addr)) && &written[int'(rd_addr)];
          if (expect_valid) expected = model[int'(rd_addr)];
        end
        if (wr_en) begin
          automatic logic [Width-1:0] old = model.exists(int'(wr_addr)) ? model[int'(wr_addr)] : '0;
          automatic logic [Width-1:0] seen =
              written.exists(int'(wr_addr)) ? written[int'(wr_addr)] : '0;
          model[int'(wr_addr)] = (old & ~wr_mask) | (wr_data & wr_mask);
          written[int'(wr_addr)] = seen | wr_mask;
        end
      end
    end
  end

  initial begin
    repeat (RandomCycles + 5) @(posedge clk);
    $display("%0d reads checked", reads_checked);
    if (reads_checked < 1000) fail("too few reads");
    finish_test();
  end

endmodule
