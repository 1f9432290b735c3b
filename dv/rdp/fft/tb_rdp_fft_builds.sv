module tb_rdp_fft_builds;

  localparam int NumBuilds = 3;
  localparam int Builds[NumBuilds] = '{256, 512, 1024};

  for (genvar build = 0; build < NumBuilds; build++) begin : g_build
    tb_rdp_fft #(.MaxFft(Builds[build])) u_tb ();
  end

  initial begin
    int max_fft;
    if (!$value$plusargs("max_fft=%d", max_fft) || !(max_fft inside {Builds})) begin
      $fatal(1, "FAIL: no build selected, give +max_fft=256, 512 or 1024");
    end
  end

endmodule
