// Gate, detection store and track manager testbenches run side by side in one simulator.
module tb_gatetrack #(
  parameter int unsigned Detections = 256,
  parameter bit          Track      = 1'b1   // the track manager test does not depend on Detections
);

  tb_det_store #(
    .Standalone (1'b0),
    .Detections (Detections)
  ) u_det_store ();

  tb_gate #(
    .Standalone (1'b0),
    .Detections (Detections)
  ) u_gate ();

  bit track_done;
  int track_errors;

  if (Track) begin : g_track
    tb_track #(
      .Standalone (1'b0)
    ) u_track ();

    assign track_done   = u_track.done;
    assign track_errors = u_track.errors;
  end else begin : g_no_track
    assign track_done   = 1'b1;
    assign track_errors = 0;
  end

  initial begin
    wait (u_det_store.done && u_gate.done && track_done);
    if (u_det_store.errors != 0 || u_gate.errors != 0 || track_errors != 0) $fatal(1);
    $finish;
  end

endmodule
