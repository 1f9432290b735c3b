module tb_rdp_netlist_butterfly;
  import ovf_rdp_pkg::*;

  localparam int RandomVectors = 40000;
  localparam int Modes = 4;  // rotate and scale
  localparam int ReportLimit = 10;
  localparam int unsigned Seed = 32'h2b9d_41e7;

  // Each edge value next to an odd and an even neighbour, so that odd sums and
  // both clamps come out of the crossed set
  localparam int EdgeCount = 9;
  localparam logic signed [SampleBits-1:0] Edge[EdgeCount] = '{
      -16'sd32768,
      -16'sd32767,
      -16'sd16385,
      -16'sd1,
      16'sd0,
      16'sd1,
      16'sd16384,
      16'sd32766,
      16'sd32767
  };

  rdp_sample_t       a;
  rdp_sample_t       b;
  logic              rotate;
  logic              scale;

  rdp_sample_t       rtl_sum;
  rdp_sample_t       rtl_difference;
  logic        [2:0] rtl_sat;
  rdp_sample_t       net_sum;
  rdp_sample_t       net_difference;
  logic        [2:0] net_sat;

  ovf_rdp_fft_butterfly u_rtl (
      .a_i         (a),
      .b_i         (b),
      .rotate_i    (rotate),
      .scale_i     (scale),
      .sum_o       (rtl_sum),
      .difference_o(rtl_difference),
      .sat_o       (rtl_sat)
  );

  ovf_rdp_fft_butterfly_netlist u_netlist (
      .a_i         (a),
      .b_i         (b),
      .rotate_i    (rotate),
      .scale_i     (scale),
      .sum_o       (net_sum),
      .difference_o(net_difference),
      .sat_o       (net_sat)
  );

  // RANDOM SOURCE
  int unsigned state = Seed;

  function automatic int unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  // Half the random components come from the edge set, and a quarter of the
  // rest are forced odd
  function automatic logic signed [SampleBits-1:0] random_component();
    int unsigned pick;
    pick = next_random();
    if (pick[0]) return Edge[pick[8:1]%EdgeCount];
    if (pick[2:1] == 2'd0) return {pick[31:17], 1'b1};
    return pick[31:16];
  endfunction

  // COMPARE
  int vectors = 0;
  int mismatches = 0;
  int scaled_odd = 0;
  int clamped = 0;

  task automatic apply(input int mode);
    logic odd_sum;
    rotate = mode[0];
    scale  = mode[1];
    #1;
    vectors++;
    odd_sum = rotate ? (a.i[0] ^ b.q[0]) || (a.q[0] ^ b.i[0])
                     : (a.i[0] ^ b.i[0]) || (a.q[0] ^ b.q[0]);
    if (scale && odd_sum) scaled_odd++;
    if (rtl_sat != '0) clamped++;
    if (rtl_sum !== net_sum || rtl_difference !== net_difference || rtl_sat !== net_sat) begin
      mismatches++;
      if (mismatches <= ReportLimit) begin
        $display("MISMATCH a=(%0d,%0d) b=(%0d,%0d) rotate=%0b scale=%0b", int'(a.i), int'(a.q),
                 int'(b.i), int'(b.q), rotate, scale);
        $display("  rtl sum=(%0d,%0d) difference=(%0d,%0d) sat=%0d", int'(rtl_sum.i),
                 int'(rtl_sum.q), int'(rtl_difference.i), int'(rtl_difference.q), rtl_sat);
        $display("  net sum=(%0d,%0d) difference=(%0d,%0d) sat=%0d", int'(net_sum.i),
                 int'(net_sum.q), int'(net_difference.i), int'(net_difference.q), net_sat);
      end
    end
  endtask

  // VECTORS
  initial begin
    for (int ai = 0; ai < EdgeCount; ai++) begin
      for (int aq = 0; aq < EdgeCount; aq++) begin
        for (int bi = 0; bi < EdgeCount; bi++) begin
          for (int bq = 0; bq < EdgeCount; bq++) begin
            a.i = Edge[ai];
            a.q = Edge[aq];
            b.i = Edge[bi];
            b.q = Edge[bq];
            for (int mode = 0; mode < Modes; mode++) apply(mode);
          end
        end
      end
    end

    for (int v = 0; v < RandomVectors; v++) begin
      a.i = random_component();
      a.q = random_component();
      b.i = random_component();
      b.q = random_component();
      apply(v % Modes);
    end

    $display("butterfly: %0d vectors, %0d scaled with an odd sum, %0d clamped, %0d mismatches",
             vectors, scaled_odd, clamped, mismatches);
    if (mismatches != 0 || vectors == 0) begin
      $display("TEST FAILED");
      $fatal(1, "butterfly netlist differs from the RTL");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
