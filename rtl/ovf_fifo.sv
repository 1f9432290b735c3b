// Synchronous FIFO in flops with a combinational head.
module ovf_fifo #(
  parameter type         T          = logic             [7:0],
  parameter int unsigned Depth      = 2,
  parameter int unsigned LevelWidth = $clog2(Depth + 1)
) (
  input  logic                  clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                  flush_i,
  input  logic                  push_i,
  input  T                      data_i,
  input  logic                  pop_i,
  output T                      data_o,
  output logic                  full_o,
  output logic                  empty_o,
  output logic [LevelWidth-1:0] level_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  T                      mem_q       [Depth];
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [LevelWidth-1:0] level_q;
  logic                  do_push;
  logic                  do_pop;

  assign full_o  = (level_q == LevelWidth'(Depth));
  assign empty_o = (level_q == '0);
  assign level_o = level_q;
  assign data_o  = mem_q[read_ptr_q];

  // A push into a full FIFO is taken only together with a pop
  assign do_push = push_i && (!full_o || pop_i);
  assign do_pop  = pop_i && !empty_o;

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      level_q     <= '0;
    end else if (flush_i) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      level_q     <= '0;
    end else begin
      if (do_push) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (do_pop) begin
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
      if (do_push && !do_pop) begin
        level_q <= level_q + 1'b1;
      end else if (do_pop && !do_push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (do_push && !flush_i) begin
      mem_q[write_ptr_q] <= data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_no_overflow :
  assert property (push_i && !flush_i |-> !full_o || pop_i);
  a_no_underflow :
  assert property (pop_i && !flush_i |-> !empty_o);
  if ((1 << LevelWidth) - 1 > Depth) begin : g_level_check
    a_level_bound :
    assert property (level_q <= LevelWidth'(Depth));
  end
  a_head_known :
  assert property (!empty_o |-> !$isunknown(data_o));
`endif

endmodule
