// Clock, cycle watchdog and checks of a unit testbench that also runs inside tb_gatetrack.
// The including module declares clk, cycle, errors, done, the parameter
// Standalone and the localparams MaxCycles and TestName, and ends its test
// with finish_test().

initial clk = 1'b0;
always #5 clk = ~clk;

// WATCHDOG
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > MaxCycles && !done) begin
    $display("TEST FAILED %s watchdog at cycle %0d", TestName, cycle);
    $fatal(1);
  end
end

task automatic check(input bit condition, input string what);
  if (!condition) begin
    errors++;
    $display("ERROR %s", what);
  end
endtask

// Inside tb_gatetrack the top module finishes once every testbench is
// done, and fails if any of them counted an error.
task automatic finish_test();
  if (errors == 0) begin
    $display("TEST PASSED %s", TestName);
  end else begin
    $display("TEST FAILED %s with %0d errors", TestName, errors);
  end
  done = 1'b1;
  if (Standalone && errors != 0) $fatal(1);
  if (Standalone) $finish;
endtask
