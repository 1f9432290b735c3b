// One FMA lane of the matrix engine with its register file and residual latches.
module ovf_lane
  import ovf_pkg::*;
#(
    parameter int unsigned Index    = 0,
    parameter int unsigned Regs     = 48,
    parameter int unsigned RegWidth = 6
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                step_start_i,
    // Issue
    input  logic                issue_i,
    input  logic [RegWidth-1:0] ra_i,
    input  logic [RegWidth-1:0] rb_i,
    input  logic                rel_i,
    input  logic [         2:0] a_sel_i,
    input  logic [         2:0] b_sel_i,
    input  logic [         2:0] c_sel_i,
    input  logic [         1:0] latch_word_i,
    input  logic                latch_direct_i,    // operand from the set being taken
    input  logic                negate_product_i,
    input  logic                negate_addend_i,
    input  logic [RegWidth-1:0] wd_i,
    input  logic                alt_dest_i,
    input  f32_t                bus_i,
    // Broadcast read port: the address is the next instruction's, taken
    // when the sequencer loads its instruction register
    input  logic                bus_addr_load_i,
    input  logic [RegWidth-1:0] bus_addr_next_i,
    input  logic                bus_read_i,
    output f32_t                bus_data_o,
    // Residual latches
    input  logic                res_write_i,
    input  logic                res_set_i,
    input  logic                res_take_i,
    input  logic                res_take_set_i,
    input  f32_t [         2:0] res_y_i,
    // Writeback
    output logic                wb_valid_o,
    output f32_t                wb_data_o
);

  // OPERAND SELECT CODES
  localparam logic [2:0] SelRa = 3'd0;
  localparam logic [2:0] SelRb = 3'd1;
  localparam logic [2:0] SelBus = 3'd2;
  localparam logic [2:0] SelLatch = 3'd3;
  localparam logic [2:0] SelOne = 3'd4;
  localparam logic [2:0] SelZero = 3'd5;
  localparam logic [2:0] SelNegZero = 3'd6;

  localparam f32_t F32NegZero = 32'h8000_0000;
  localparam int unsigned LatchWords = 3;
  localparam int unsigned LatchSets = 2;
  // A lane with fewer registers indexes them with fewer bits. The microcode
  // never names a register above the lane's count, which the assertions check.
  localparam int unsigned IndexWidth = $clog2(Regs);

  f32_t                regs_q     [        Regs];
  f32_t [         2:0] latch_q    [   LatchSets];
  f32_t [         2:0] taken_q;
  f32_t [         2:0] latch_src;
  logic [RegWidth-1:0] ra_eff;
  logic [RegWidth-1:0] wd_eff;
  logic [RegWidth-1:0] bus_addr_q;
  f32_t                ra_data;
  f32_t                rb_data;
  f32_t                latch_data;
  f32_t                op_a_d;
  f32_t                op_b_d;
  f32_t                op_c_d;
  f32_t                op_a_q;
  f32_t                op_b_q;
  f32_t                op_c_q;
  logic                op_valid_q;
  logic                op_np_q;
  logic                op_na_q;
  logic [RegWidth-1:0] dest_q     [FmaLatency+1];
  logic                fma_valid;
  f32_t                fma_result;
  // Exception flags are not needed, a NaN pivot is caught by the RSQRT flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         3:0] fma_flags;
  /* verilator lint_on UNUSEDSIGNAL */

  // EFFECTIVE ADDRESSES
  // Relative addressing adds the lane index so that one instruction can place
  // a matrix band at a different column in every row.
  assign ra_eff = rel_i ? ra_i + RegWidth'(Index) : ra_i;
  assign wd_eff = alt_dest_i ? rb_i : (rel_i ? wd_i + RegWidth'(Index) : wd_i);

  // BROADCAST READ ADDRESS
  // A copy of the bus index of the sequencer's instruction register, loaded
  // on the same condition, so that the read of another lane's operand starts
  // at a flop of this lane and not at the far side of the engine.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_addr_q <= '0;
    end else if (bus_addr_load_i) begin
      bus_addr_q <= bus_addr_next_i;
    end
  end

  // REGISTER READS WITH BYPASS
  function automatic f32_t read_port(input logic [RegWidth-1:0] addr);
    if (fma_valid && dest_q[FmaLatency] == addr) begin
      return fma_result;
    end
    return regs_q[addr[IndexWidth-1:0]];
  endfunction

  assign ra_data    = read_port(ra_eff);
  assign rb_data    = read_port(rb_i);
  assign bus_data_o = read_port(bus_addr_q);
  // The instruction that takes a batch reads its set directly, because the
  // working copy is written at the end of that cycle.
  assign latch_src  = latch_direct_i ? latch_q[res_take_set_i] : taken_q;
  assign latch_data = (latch_word_i < 2'(LatchWords)) ? latch_src[latch_word_i] : F32PosZero;

  function automatic f32_t pick(input logic [2:0] sel);
    unique case (sel)
      SelRa:      return ra_data;
      SelRb:      return rb_data;
      SelBus:     return bus_i;
      SelLatch:   return latch_data;
      SelOne:     return F32One;
      SelZero:    return F32PosZero;
      SelNegZero: return F32NegZero;
      default:    return F32PosZero;
    endcase
  endfunction

  assign op_a_d = pick(a_sel_i);
  assign op_b_d = pick(b_sel_i);
  assign op_c_d = pick(c_sel_i);

  // OPERAND REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      op_a_q  <= op_a_d;
      op_b_q  <= op_b_d;
      op_c_q  <= op_c_d;
      op_np_q <= negate_product_i;
      op_na_q <= negate_addend_i;
    end
  end

  // Destination travels beside the FMA so that writeback needs no lookup.
  always_ff @(posedge clk_i) begin
    dest_q[0] <= wd_eff;
    for (int unsigned s = 1; s <= FmaLatency; s++) begin
      dest_q[s] <= dest_q[s-1];
    end
  end

  ovf_fma u_fma (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (op_valid_q),
      .a_i             (op_a_q),
      .b_i             (op_b_q),
      .c_i             (op_c_q),
      .negate_product_i(op_np_q),
      .negate_addend_i (op_na_q),
      .valid_o         (fma_valid),
      .result_o        (fma_result),
      .flags_o         (fma_flags)
  );

  // WRITEBACK AND LATCH
  always_ff @(posedge clk_i) begin
    if (fma_valid) begin
      regs_q[dest_q[FmaLatency][IndexWidth-1:0]] <= fma_result;
    end
    if (res_write_i) begin
      latch_q[res_set_i] <= res_y_i;
    end
    // The batch is copied at its acknowledge. The gate unit refills its set
    // from then on and may fill the other set before the acknowledge.
    if (res_take_i) begin
      taken_q <= latch_q[res_take_set_i];
    end
  end

  assign wb_valid_o = fma_valid;
  assign wb_data_o  = fma_result;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [Regs-1:0] written_q;
  logic            read_a;
  logic            read_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (step_start_i) begin
      written_q <= '0;
    end else if (fma_valid) begin
      written_q[dest_q[FmaLatency][IndexWidth-1:0]] <= 1'b1;
    end
  end

  function automatic logic was_written(input logic [RegWidth-1:0] addr);
    return written_q[addr[IndexWidth-1:0]] || (fma_valid && dest_q[FmaLatency] == addr);
  endfunction

  assign read_a = issue_i && (a_sel_i == SelRa || b_sel_i == SelRa || c_sel_i == SelRa);
  assign read_b = issue_i && (a_sel_i == SelRb || b_sel_i == SelRb || c_sel_i == SelRb);

  a_read_a_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_a |-> ra_eff < RegWidth'(Regs) && was_written(
      ra_eff
  ));
  a_read_b_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_b |-> rb_i < RegWidth'(Regs) && was_written(
      rb_i
  ));
  a_read_bus_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus_read_i |-> bus_addr_q < RegWidth'(Regs) && was_written(
      bus_addr_q
  ));
  a_dest_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> wd_eff < RegWidth'(Regs));
  a_no_issue_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_start_i |-> !op_valid_q && !fma_valid);
`endif

endmodule
