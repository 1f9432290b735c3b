// Binary32 compares and association store types of the gate unit.
package ovf_gate_pkg;
  import ovf_pkg::*;

  localparam f32_t F32PosInf = 32'h7f80_0000;
  localparam f32_t F32Pi     = 32'h4049_0fdb;

  // Best pair of a detection in one association round
  typedef struct packed {
    f32_t                  distance;
    logic [SlotWidth-1:0]  slot;
    logic [RoundWidth-1:0] round;
  } ovf_best_t;

  // Only some bits of the operand decide these two tests
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic f32_is_nan(f32_t value);
    return (value[30:23] == 8'hff) && (value[22:0] != '0);
  endfunction

  function automatic logic f32_is_finite(f32_t value);
    return value[30:23] != 8'hff;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Operands must not be NaN. Zeros of either sign compare equal.
  function automatic logic f32_lt(f32_t a, f32_t b);
    logic result;
    if ((a[30:0] == '0) && (b[30:0] == '0)) begin
      result = 1'b0;
    end else if (a[31] != b[31]) begin
      result = a[31];
    end else if (!a[31]) begin
      result = a[30:0] < b[30:0];
    end else begin
      result = a[30:0] > b[30:0];
    end
    return result;
  endfunction

  function automatic logic f32_le(f32_t a, f32_t b);
    return !f32_lt(b, a);
  endfunction

endpackage
