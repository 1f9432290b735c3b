// Gate, detection store and track manager testbenches run side by side in one simulator.
module tb_gatetrack;

  tb_det_store #(
    .Standalone (1'b0)
  ) u_det_store ();

  tb_gate #(
    .Standalone (1'b0)
  ) u_gate ();

  tb_track #(
    .Standalone (1'b0)
  ) u_track ();

  initial begin
    wait (u_det_store.done && u_gate.done && u_track.done);
    $finish;
  end

endmodule
