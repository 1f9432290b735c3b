// Reorder buffer of the FFT: bins of bit-reversed position out in natural order.
module ovf_rdp_fft_reorder
  import ovf_rdp_pkg::*;
#(
  parameter int unsigned Log = 9  // log2 of the largest vector
) (
  input  logic                        clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                        clear_i,
  input  logic                        advance_i,
  input  logic                        empty_i,     // no live sample anywhere in the chain
  input  logic        [ LogWidth-1:0] size_log_i,
  input  logic        [MaxFftLog-1:0] mask_i,
  input  rdp_sample_t                 data_i,
  input  logic        [MaxFftLog-1:0] index_i,     // bit-reversed bin of data_i
  input  logic                        live_i,
  output rdp_sample_t                 data_o,
  output logic        [MaxFftLog-1:0] index_o,     // bin of data_o
  output logic                        live_o
);

  localparam int unsigned Depth = 1 << Log;

  typedef logic [Log-1:0] addr_t;

  function automatic addr_t reverse(logic [MaxFftLog-1:0] index, logic [LogWidth-1:0] size_log);
    addr_t flipped;
    for (int unsigned b = 0; b < Log; b++) begin
      flipped[b] = index[Log-1-b];
    end
    return flipped >> (LogWidth'(Log) - size_log);
  endfunction

  // In even vectors sample n goes to address n, in odd vectors to address
  // bitrev(n). Each read frees the address that the next vector's sample of
  // the same position takes one advance later.
  function automatic addr_t address(logic odd, logic [MaxFftLog-1:0] index,
                                    logic [LogWidth-1:0] size_log);
    return odd ? reverse(index, size_log) : addr_t'(index);
  endfunction

  // WRITE SIDE
  rdp_sample_t                 write_data_q;
  logic        [MaxFftLog-1:0] write_index_q;
  logic                        write_live_q;
  logic                        odd_q;
  logic                        previous_live_q;
  logic                        write_end;
  logic                        next_odd;

  assign write_end = (write_index_q & mask_i) == mask_i;
  assign next_odd  = odd_q ^ write_end;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      write_data_q <= data_i;
    end
  end

  // READ SIDE
  // The read address is the write address of the next advance. The vector
  // read is the one before the vector of data_i.
  logic                        read_live;
  logic        [MaxFftLog-1:0] read_index_q;
  logic                        read_live_q;
  rdp_sample_t                 read_data;
  rdp_sample_t                 data_q;
  logic        [MaxFftLog-1:0] index_q;
  logic                        live_q;

  assign read_live = ((index_i & mask_i) == '0) ? write_live_q : previous_live_q;

  ovf_sram_2p #(
    .Depth(Depth),
    .Width($bits(rdp_sample_t))
  ) u_ram (
    .clk_i    (clk_i),
    .wr_en_i  (advance_i),
    .wr_addr_i(address(odd_q, write_index_q & mask_i, size_log_i)),
    .wr_data_i(write_data_q),
    .wr_mask_i({$bits(rdp_sample_t) {1'b1}}),
    .rd_en_i  (advance_i),
    .rd_addr_i(address(next_odd, index_i & mask_i, size_log_i)),
    .rd_data_o(read_data)
  );

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      data_q <= read_data;
    end
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q   <= '0;
      write_live_q    <= 1'b0;
      odd_q           <= 1'b0;
      previous_live_q <= 1'b0;
      read_index_q    <= '0;
      read_live_q     <= 1'b0;
      index_q         <= '0;
      live_q          <= 1'b0;
    end else if (clear_i) begin
      write_index_q   <= '0;
      write_live_q    <= 1'b0;
      odd_q           <= 1'b0;
      previous_live_q <= 1'b0;
      read_index_q    <= '0;
      read_live_q     <= 1'b0;
      index_q         <= '0;
      live_q          <= 1'b0;
    end else begin
      if (advance_i) begin
        write_index_q <= index_i;
        write_live_q  <= live_i;
        odd_q         <= next_odd;
        read_index_q  <= index_i & mask_i;
        read_live_q   <= read_live;
        index_q       <= read_index_q;
        live_q        <= read_live_q;
      end
      if (empty_i) begin
        previous_live_q <= 1'b0;
      end else if (advance_i && write_end) begin
        previous_live_q <= write_live_q;
      end
    end
  end

  assign data_o  = data_q;
  assign index_o = index_q;
  assign live_o  = live_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_size :
  assert property (write_live_q |-> size_log_i <= LogWidth'(Log) && size_log_i >= LogWidth'(4));
  a_live_starts_at_first_bin :
  assert property (advance_i && !clear_i && read_live && !read_live_q |-> (index_i & mask_i) == '0);
  a_live_ends_at_last_bin :
  assert property (advance_i && !clear_i && !read_live && read_live_q |-> read_index_q == mask_i);
`endif

endmodule
