// Tiling of RAMs onto SRAM macros.
package ovf_sram_pkg;

  // Arrays above this size go to macros, smaller ones stay in flops. The RAM
  // wrappers read it in synthesis only, as simulation keeps every array in
  // flops. The detection store sizes its mark RAMs by it in every build.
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
