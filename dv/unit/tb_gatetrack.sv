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

  if (Track) begin : g_track
    tb_track #(
      .Standalone (1'b0)
    ) u_track ();

    assign track_done = u_track.done;
  end else begin : g_no_track
    assign track_done = 1'b1;
  end

  initial begin
    wait (u_det_store.done && u_gate.done && track_done);
    $finish;
  end

endmodule
