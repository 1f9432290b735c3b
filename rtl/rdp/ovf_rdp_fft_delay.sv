// Delay line of the FFT that moves one entry on each advance of the chain.
module ovf_rdp_fft_delay #(
  parameter int unsigned Length   = 4,
  parameter int unsigned Width    = 32,
  parameter int unsigned RamFloor = 64   // shortest line kept in a RAM macro
) (
  input  logic             clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic             rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic             advance_i,
  input  logic [Width-1:0] data_i,
  output logic [Width-1:0] data_o      // data_i of Length advances before
);

  if (Length >= RamFloor) begin : g_ram
    // RAM LINE
    // The read is issued two advances ahead of its use: one for the RAM and
    // one for the register that takes its data, so the read address runs two
    // entries ahead of the write address and never meets it.
    // Lines of 64 and 128 samples stay at or below the flop limit of the RAM
    // wrapper but cost more in flops than a 256-word macro, so every RAM line
    // asks for a macro.
    localparam int unsigned AddrBits = $clog2(Length);

    logic [AddrBits-1:0] write_addr_q;
    logic [AddrBits-1:0] read_addr;
    logic [   Width-1:0] read_data;
    logic [   Width-1:0] data_q;

    assign read_addr = write_addr_q + AddrBits'(2);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_addr_q <= '0;
      end else if (advance_i) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
    end

    ovf_sram_2p #(
      .Depth(Length),
      .Width(Width),
      .Macro(1'b1)
    ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (advance_i),
      .wr_addr_i(write_addr_q),
      .wr_data_i(data_i),
      .wr_mask_i({Width{1'b1}}),
      .rd_en_i  (advance_i),
      .rd_addr_i(read_addr),
      .rd_data_o(read_data)
    );

    always_ff @(posedge clk_i) begin
      if (advance_i) begin
        data_q <= read_data;
      end
    end

    assign data_o = data_q;
  end else begin : g_flops
    // SHIFT REGISTER
    logic [Width-1:0] line_q[Length];

    always_ff @(posedge clk_i) begin
      if (advance_i) begin
        line_q[0] <= data_i;
        for (int unsigned k = 1; k < Length; k++) begin
          line_q[k] <= line_q[k-1];
        end
      end
    end

    assign data_o = line_q[Length-1];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_advance_known :
  assert property (!$isunknown(advance_i));
  if (Length >= RamFloor) begin : g_ram_check
    a_no_collision :
    assert property (advance_i |-> g_ram.read_addr != g_ram.write_addr_q);
  end
  initial begin
    a_length : assert (Length >= 1 && (Length & (Length - 1)) == 0);
  end
`endif

endmodule
