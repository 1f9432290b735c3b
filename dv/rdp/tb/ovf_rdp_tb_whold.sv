// Holds the AXI W channel in long runs between the engine and the memory model.
module ovf_rdp_tb_whold #(
    parameter type axi_req_t = logic,
    parameter type axi_rsp_t = logic
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t dut_req_i,
    output axi_rsp_t dut_rsp_o,
    output axi_req_t mem_req_o,
    input  axi_rsp_t mem_rsp_i
);

  /* verilator lint_off BLKSEQ */

  localparam int unsigned PerMille = 1000;

  // SETTINGS
  int unsigned start_permille;  // chance a cycle starts a run, 0 leaves the channel alone
  int unsigned run_min;
  int unsigned run_max;
  longint unsigned rng;

  // STATE
  int unsigned remaining;
  logic hold;
  longint unsigned held_cycles;

  initial begin
    start_permille = 0;
    run_min = 1;
    run_max = 1;
    rng = 64'h2545_f491_4f6c_dd1d;
    remaining = 0;
    hold = 1'b0;
    held_cycles = 0;
  end

  task automatic set_runs(input int unsigned permille, input int unsigned low,
                          input int unsigned high);
    start_permille = permille;
    run_min = low;
    run_max = high < low ? low : high;
  endtask

  function automatic int unsigned draw();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng[47:16];
  endfunction

  // The memory sees no WVALID and the engine no WREADY during a run, so both
  // sides agree that no beat moved.
  always_comb begin
    mem_req_o = dut_req_i;
    dut_rsp_o = mem_rsp_i;
    mem_req_o.w_valid = dut_req_i.w_valid && !hold;
    dut_rsp_o.w_ready = mem_rsp_i.w_ready && !hold;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining = 0;
      hold <= 1'b0;
    end else begin
      if (remaining != 0) begin
        remaining--;
      end else if (start_permille != 0 && draw() % PerMille < start_permille) begin
        remaining = run_min + draw() % (run_max - run_min + 1);
      end
      if (remaining != 0) held_cycles++;
      hold <= remaining != 0;
    end
  end

endmodule
