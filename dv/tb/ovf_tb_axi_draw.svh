// Stall and latency draws of the AXI memory models.
// The including module declares rng, latency_min, latency_max,
// stall_percent, errors and last_error.

localparam int unsigned Percent = 100;

// CONTROL
task automatic set_seed(input longint unsigned seed);
  rng = seed ^ 64'h9e37_79b9_7f4a_7c15;
  if (rng == 0) rng = 64'h1;
endtask

task automatic set_latency(input int unsigned low, input int unsigned high);
  latency_min = low;
  latency_max = high;
endtask

task automatic set_stall(input int unsigned percent);
  stall_percent = percent;
endtask

function automatic void note_error(input string text);
  errors++;
  last_error = text;
  $display("[%0t] AXI memory: %s", $time, text);
endfunction

// RANDOM DRAWS
function automatic int unsigned draw();
  rng ^= rng << 13;
  rng ^= rng >> 7;
  rng ^= rng << 17;
  return rng[47:16];
endfunction

function automatic bit stall();
  if (stall_percent == 0) return 1'b0;
  return (draw() % Percent) < stall_percent;
endfunction

function automatic int unsigned latency();
  if (latency_max <= latency_min) return latency_min;
  return latency_min + draw() % (latency_max - latency_min + 1);
endfunction
