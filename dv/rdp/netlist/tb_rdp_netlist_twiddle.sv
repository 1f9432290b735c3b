module tb_rdp_netlist_twiddle #(
    parameter int unsigned Log = 8
);
  import ovf_rdp_pkg::*;

  localparam int Cycles = 40000;
  localparam int FlushCycles = 8;  // advancing cycles that fill every data register
  localparam int ReportLimit = 10;
  localparam int unsigned Seed = 32'h6a09_e667;

  localparam int EdgeCount = 6;
  localparam logic signed [SampleBits-1:0] Edge[EdgeCount] = '{
      -16'sd32768,
      -16'sd32767,
      -16'sd1,
      16'sd0,
      16'sd1,
      16'sd32767
  };

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        clear;
  logic                        advance;
  logic                        first_step;
  rdp_sample_t                 data;
  logic        [MaxFftLog-1:0] index;
  logic                        live;

  rdp_sample_t                 rtl_data;
  logic        [MaxFftLog-1:0] rtl_index;
  logic                        rtl_live;
  logic        [          1:0] rtl_sat;
  rdp_sample_t                 net_data;
  logic        [MaxFftLog-1:0] net_index;
  logic                        net_live;
  logic        [          1:0] net_sat;

  ovf_rdp_fft_twiddle #(
      .Log(Log)
  ) u_rtl (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .advance_i   (advance),
      .first_step_i(first_step),
      .data_i      (data),
      .index_i     (index),
      .live_i      (live),
      .data_o      (rtl_data),
      .index_o     (rtl_index),
      .live_o      (rtl_live),
      .sat_o       (rtl_sat)
  );

  ovf_rdp_fft_twiddle_netlist u_netlist (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .advance_i   (advance),
      .first_step_i(first_step),
      .data_i      (data),
      .index_i     (index),
      .live_i      (live),
      .data_o      (net_data),
      .index_o     (net_index),
      .live_o      (net_live),
      .sat_o       (net_sat)
  );

  always #5 clk = !clk;

  // RANDOM SOURCE
  int unsigned state = Seed;

  function automatic int unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic logic signed [SampleBits-1:0] random_component();
    int unsigned pick;
    pick = next_random();
    if (pick[1:0] == 2'd0) return Edge[pick[9:2]%EdgeCount];
    return pick[31:16];
  endfunction

  // STIMULUS
  // Inputs change after the falling edge and outputs are compared before it
  int cycle = 0;
  int compared = 0;
  int clamped = 0;
  int mismatches = 0;

  task automatic drive(input logic flush);
    int unsigned pick;
    pick       = next_random();
    clear      = !flush && pick[7:0] == 8'd0;
    advance    = flush || pick[11:8] != 4'd0;
    first_step = pick[12];
    live       = flush || pick[15:13] != 3'd0;
    index      = MaxFftLog'(next_random());
    data.i     = random_component();
    data.q     = random_component();
  endtask

  task automatic compare();
    if (rtl_sat != '0) clamped++;
    compared++;
    if (rtl_data !== net_data || rtl_index !== net_index || rtl_live !== net_live ||
        rtl_sat !== net_sat) begin
      mismatches++;
      if (mismatches <= ReportLimit) begin
        $display("MISMATCH cycle %0d", cycle);
        $display("  rtl data=(%0d,%0d) index=%0d live=%0b sat=%0d", int'(rtl_data.i),
                 int'(rtl_data.q), rtl_index, rtl_live, rtl_sat);
        $display("  net data=(%0d,%0d) index=%0d live=%0b sat=%0d", int'(net_data.i),
                 int'(net_data.q), net_index, net_live, net_sat);
      end
    end
  endtask

  initial begin
    drive(1'b1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle >= FlushCycles) compare();
      drive(cycle < FlushCycles);
    end

    $display("twiddle Log %0d: %0d cycles compared, %0d with a clamp, %0d mismatches", Log,
             compared, clamped, mismatches);
    if (mismatches != 0 || compared == 0) begin
      $display("TEST FAILED");
      $fatal(1, "twiddle netlist differs from the RTL");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
