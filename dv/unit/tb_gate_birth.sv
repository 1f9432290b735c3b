// Unit testbench of the birth search: directed, random and store-fill inputs against a word model.
module tb_gate_birth #(
  parameter int unsigned Detections = 300
);
  import ovf_pkg::*;

  localparam ovf_cfg_t Cfg = '{
    Clients: 3,
    Tracks: 96,
    Detections: Detections,
    Lanes: 8,
    DescQueueDepth: 4,
    ComplQueueDepth: 4,
    AxiAddrWidth: 40,
    AxiIdWidth: 4
  };

  localparam int unsigned GroupSize = 32;
  localparam int unsigned LastGroup = ((Detections - 1) / GroupSize) * GroupSize;
  localparam int unsigned TailFirst = Detections - 12;  // 288 in the build of 300
  localparam int unsigned RandomCycles = 20_000;
  localparam int unsigned FillRuns = 24;
  localparam int unsigned WatchdogCycles = 100_000;
  localparam int unsigned ErrorLines = 19;

  logic                     clk;
  logic                     rst_n;
  logic [   Detections-1:0] held;
  logic [DetCountWidth-1:0] stored;
  logic                     valid;
  logic [     DetWidth-1:0] next;

  ovf_gate_birth #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .held_i  (held),
    .stored_i(stored),
    .valid_o (valid),
    .next_o  (next)
  );

  // CLOCK, WATCHDOG AND ERRORS
  `include "ovf_tb_unit_common.svh"

  // MODEL
  // Lowest stored entry without a holder, or the count when there is none
  function automatic int lowest_free(logic [Detections-1:0] bits, int count);
    for (int i = 0; i < count; i++) begin
      if (!bits[i]) return i;
    end
    return count;
  endfunction

  // CHECKER
  // The output before an edge answers the vector and count of two edges
  // earlier. Every result is checked, including those whose count changed
  // on the following edge.
  logic [   Detections-1:0] held_d1;
  logic [   Detections-1:0] held_d2;
  int                       stored_d1;
  int                       stored_d2;
  int                       edges = 0;
  int                       checks = 0;
  int                       checks_valid = 0;
  int                       checks_tail = 0;   // valid result in the last group
  int                       checks_full = 0;   // every stored entry held
  int                       checks_rise = 0;   // count rose on the next edge
  int                       checks_clear = 0;  // count cleared on the next edge

  always @(posedge clk) begin
    if (!rst_n) begin
      edges = 0;
      // The output keeps its random start value up to the first edge in reset
      if (valid && cycle > 0) fail("valid_o during reset");
    end else begin
      if (edges >= 2) begin
        automatic int free = lowest_free(held_d2, stored_d2);
        automatic bit expect_valid = free < stored_d2;
        checks++;
        if (valid != expect_valid || (expect_valid && int'(next) != free)) begin
          fail($sformatf("stored %0d then %0d, lowest free %0d: valid_o %0d next_o %0d",
                         stored_d2, stored_d1, free, valid, next));
        end
        if (expect_valid) checks_valid++;
        if (expect_valid && free >= int'(LastGroup)) checks_tail++;
        if (!expect_valid && stored_d2 > 0) checks_full++;
        if (stored_d1 > stored_d2) checks_rise++;
        if (stored_d1 == 0 && stored_d2 > 0) checks_clear++;
      end
      edges++;
    end
    held_d2   = held_d1;
    stored_d2 = stored_d1;
    held_d1   = held;
    stored_d1 = int'(stored);
  end

  // STIMULUS
  // Entries at and above the stored count are never held
  function automatic int random_count();
    case ($urandom_range(4))
      0: return Detections;
      1: return 0;
      2, 3: return $urandom_range(Detections, TailFirst);
      default: return $urandom_range(Detections);
    endcase
  endfunction

  function automatic logic [Detections-1:0] random_held(int count);
    logic [Detections-1:0] bits = '0;
    int point;
    int percent;
    case ($urandom_range(3))
      // All held below a point, random above it
      0, 1: begin
        case ($urandom_range(3))
          0: point = count;
          1: point = (count > 0) ? count - 1 : 0;
          2: point = (count > int'(TailFirst)) ? $urandom_range(count, TailFirst) : count;
          default: point = $urandom_range(count);
        endcase
        percent = $urandom_range(100);
        for (int i = 0; i < count; i++) begin
          bits[i] = (i < point) || (i > point && $urandom_range(99) < percent);
        end
      end
      // Random density
      2: begin
        percent = $urandom_range(100);
        for (int i = 0; i < count; i++) bits[i] = $urandom_range(99) < percent;
      end
      default: bits = '0;
    endcase
    return bits;
  endfunction

  task automatic drive(logic [Detections-1:0] bits, int count);
    held   = bits;
    stored = DetCountWidth'(count);
  endtask

  // The store adds at most one detection a cycle. Held bits are marked one
  // at a time, or cover every stored entry but the last few. A client clear
  // empties the held bits, and with an early end the run buffer too.
  task automatic fill();
    logic [Detections-1:0] bits = '0;
    int count = 0;
    int rate = $urandom_range(100, 30);
    int clear_at = ($urandom_range(1) == 0) ? $urandom_range(Detections, 1) : Detections + 1;
    int after_full = 0;
    int lag;
    while (after_full < 20) begin
      @(negedge clk);
      if (count < Detections && $urandom_range(99) < rate) count++;
      case ($urandom_range(9))
        0, 1, 2, 3, 4: begin
          lag = $urandom_range(4);
          lag = (lag < 3) ? 0 : lag - 2;
          for (int i = 0; i < Detections; i++) bits[i] |= i + lag < count;
        end
        5, 6, 7: begin
          if (count > 0) bits[$urandom_range(count - 1)] = 1'b1;
        end
        default: ;
      endcase
      if (count >= clear_at) begin
        bits = '0;
        if ($urandom_range(3) != 0) count = 0;
        clear_at = Detections + 1;
      end
      drive(bits, count);
      if (count == Detections) after_full++;
    end
  endtask

  // Holds one vector and count over two edges and checks the result directly
  task automatic directed(int below, int count, bit expect_valid, int expect_next, string what);
    logic [Detections-1:0] bits = '0;
    for (int i = 0; i < below; i++) bits[i] = 1'b1;
    @(negedge clk);
    drive(bits, count);
    repeat (2) @(negedge clk);
    if (valid != expect_valid || (expect_valid && int'(next) != expect_next)) begin
      fail($sformatf("%s: valid_o %0d next_o %0d, expected %0d %0d", what, valid, next,
                     expect_valid, expect_next));
    end
  endtask

  initial begin
    int count;

    $display("tb_gate_birth: %0d detections", Detections);
    rst_n = 1'b0;
    drive('0, 0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Directed cases
    directed(Detections - 1, Detections, 1'b1, Detections - 1, "last entry free");
    directed(Detections, Detections, 1'b0, 0, "every entry held");
    directed(0, 0, 1'b0, 0, "nothing stored");
    directed(LastGroup, Detections, 1'b1, LastGroup, "first entry of the last group free");
    directed(TailFirst + 1, TailFirst + 1, 1'b0, 0, "every stored entry held");

    // Random vectors, each count kept for a few cycles
    count = random_count();
    drive(random_held(count), count);
    for (int unsigned c = 0; c < RandomCycles; c++) begin
      @(negedge clk);
      if ($urandom_range(3) == 0) begin
        count = random_count();
        drive(random_held(count), count);
      end else if ($urandom_range(1) == 0) begin
        drive(random_held(count), count);
      end
    end

    // Store fills
    for (int unsigned r = 0; r < FillRuns; r++) fill();
    repeat (3) @(negedge clk);

    $display("%0d results checked, %0d valid, %0d in the last group, %0d with every entry held",
             checks, checks_valid, checks_tail, checks_full);
    $display("%0d results with the count rising and %0d with it cleared on the next edge",
             checks_rise, checks_clear);
    if (checks_tail < 100 || checks_full < 100 || checks < int'(RandomCycles) / 2
        || checks_rise < 1000 || checks_clear < 100) begin
      fail("too few results of one kind");
    end

    finish_test("TEST PASSED tb_gate_birth");
  end

endmodule
