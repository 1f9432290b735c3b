// Tiling of RAMs onto SRAM macros.
package ovf_sram_pkg;

  // Arrays above this size go to macros, smaller ones stay in flops. Only
  // synthesis reads it, as simulation keeps every array in flops.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned FlopBits = 4096;
  /* verilator lint_on UNUSEDPARAM */

  function automatic int unsigned tiles(int unsigned size, int unsigned tile_size);
    return (size + tile_size - 1) / tile_size;
  endfunction

  function automatic int unsigned select_bits(int unsigned rows);
    return (rows > 1) ? $clog2(rows) : 1;
  endfunction

endpackage
