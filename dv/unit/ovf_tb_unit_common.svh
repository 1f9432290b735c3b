// Clock, cycle watchdog and error count of a unit testbench.
// The including module declares clk and the localparams WatchdogCycles and
// ErrorLines (0 prints every error), and ends its test with finish_test().

int     errors = 0;
longint cycle = 0;

initial begin
  clk = 1'b0;
  forever #5 clk = ~clk;
end

// The watchdog stops with $fatal, so that the run exits non-zero.
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > longint'(WatchdogCycles)) begin
    $display("TEST FAILED: watchdog after %0d cycles", cycle);
    $fatal(1);
  end
end

function automatic void fail(string msg);
  errors++;
  if (ErrorLines == 0 || errors <= ErrorLines) $display("[%0t] ERROR: %s", $time, msg);
endfunction

// A failed test stops with $fatal too, so that no runner has to rely on
// the pass line alone.
task automatic finish_test(string passed = "TEST PASSED");
  if (errors != 0) begin
    $display("TEST FAILED: %0d errors", errors);
    $fatal(1);
  end
  $display("%s", passed);
  $finish;
endtask
