module tb_rdp_cfar_builds;

  localparam int NumBuilds = 3;
  localparam int MaxRange[NumBuilds] = '{256, 512, 1024};
  localparam int MaxDoppler[NumBuilds] = '{64, 256, 256};

  for (genvar build = 0; build < NumBuilds; build++) begin : g_build
    tb_rdp_cfar #(
        .MaxRange  (MaxRange[build]),
        .MaxDoppler(MaxDoppler[build])
    ) u_tb ();
  end

  initial begin
    int max_range;
    if (!$value$plusargs("max_range=%d", max_range) || !(max_range inside {MaxRange})) begin
      $fatal(1, "FAIL: no build selected, give +max_range=256, 512 or 1024");
    end
  end

endmodule
