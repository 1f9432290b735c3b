// Unit test of the detection store: load checks, fences and read back.
module tb_det_store #(
  parameter bit Standalone = 1'b1
);
  import ovf_pkg::*;

  localparam ovf_cfg_t Cfg = '{
    Clients:         1,
    Tracks:          64,
    Detections:      256,
    Lanes:           8,
    DescQueueDepth:  4,
    ComplQueueDepth: 4,
    AxiAddrWidth:    40,
    AxiIdWidth:      4
  };
  localparam int unsigned MaxCycles = 20000;
  localparam logic [31:0] Inf = 32'h7f80_0000;
  localparam logic [31:0] Nan = 32'h7fc0_0000;
  localparam logic [31:0] Pi  = 32'h4049_0fdb;

  logic                     clk;
  logic                     rst_n;
  logic                     clear;
  f32_t                     r_min;
  f32_t                     r_max;
  logic                     load_start;
  logic                     beat_valid;
  logic [63:0]              beat;
  logic                     load_error;
  logic                     load_done;
  logic [DetCountWidth-1:0] stored;
  logic [DetCountWidth-1:0] rejected;
  f32_t                     fences [FencesPerClient];
  logic                     rd_en;
  logic [DetWidth-1:0]      rd_addr;
  ovf_det_t                 rd_data;

  int errors;
  int cycle;
  bit done;

  ovf_det_store #(
    .Cfg (Cfg)
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .clear_i           (clear),
    .r_min_i           (r_min),
    .r_max_i           (r_max),
    .load_start_i      (load_start),
    .load_beat_valid_i (beat_valid),
    .load_beat_i       (beat),
    .load_error_i      (load_error),
    .load_done_o       (load_done),
    .stored_o          (stored),
    .rejected_o        (rejected),
    .fences_o          (fences),
    .rd_en_i           (rd_en),
    .rd_addr_i         (rd_addr),
    .rd_data_o         (rd_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles && !done) begin
      $display("TEST FAILED tb_det_store watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Binary32 bits of a value that binary32 holds exactly
  function automatic logic [31:0] f32(real value);
    logic [63:0] bits;
    bits = $realtobits(value);
    if (bits[62:0] == '0) return {bits[63], 31'd0};
    return {bits[63], 8'(bits[62:52] - 11'd1023 + 11'd127), bits[51:29]};
  endfunction

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("ERROR %s", what);
    end
  endtask

  // Detections of the list, with what the store must do with each
  logic [31:0] list_range[$];
  logic [31:0] list_azimuth[$];
  logic [31:0] list_doppler[$];
  bit          list_keep[$];

  task automatic push(input logic [31:0] range, input logic [31:0] azimuth,
                      input logic [31:0] doppler, input bit keep);
    list_range.push_back(range);
    list_azimuth.push_back(azimuth);
    list_doppler.push_back(doppler);
    list_keep.push_back(keep);
  endtask

  task automatic clear_list();
    list_range.delete();
    list_azimuth.delete();
    list_doppler.delete();
    list_keep.delete();
  endtask

  task automatic send_list(input int gap_percent);
    @(posedge clk);
    load_start <= 1'b1;
    @(posedge clk);
    load_start <= 1'b0;
    for (int i = 0; i < list_range.size(); i++) begin
      for (int b = 0; b < 2; b++) begin
        while ($urandom_range(99) < gap_percent) begin
          beat_valid <= 1'b0;
          @(posedge clk);
        end
        beat_valid <= 1'b1;
        beat <= (b == 0) ? {list_azimuth[i], list_range[i]} : {32'hdead_beef, list_doppler[i]};
        @(posedge clk);
      end
    end
    beat_valid <= 1'b0;
    @(posedge clk);
    while (!load_done) @(posedge clk);
  endtask

  task automatic read_entry(input int addr, output ovf_det_t data);
    rd_en   <= 1'b1;
    rd_addr <= DetWidth'(addr);
    @(posedge clk);
    rd_en <= 1'b0;
    @(posedge clk);
    data = rd_data;
  endtask

  task automatic check_list();
    int       kept;
    int       dropped;
    ovf_det_t data;
    logic [31:0] fence_expect [FencesPerClient];
    kept    = 0;
    dropped = 0;
    foreach (fence_expect[f]) fence_expect[f] = Inf;
    for (int i = 0; i < list_range.size(); i++) begin
      if (list_keep[i]) begin
        if (kept % 32 == 0) fence_expect[kept / 32] = list_range[i];
        read_entry(kept, data);
        check(data.range == list_range[i] && data.azimuth == list_azimuth[i]
              && data.doppler == list_doppler[i] && data.index == DetWidth'(i),
              $sformatf("entry %0d holds %h %h %h %0d, list %0d: %h %h %h", kept, data.range,
                        data.azimuth, data.doppler, data.index, i, list_range[i], list_azimuth[i], list_doppler[i]));
        kept++;
      end else begin
        dropped++;
      end
    end
    check(stored == DetCountWidth'(kept), $sformatf("stored %0d, expected %0d", stored, kept));
    check(rejected == DetCountWidth'(dropped),
          $sformatf("rejected %0d, expected %0d", rejected, dropped));
    foreach (fence_expect[f]) begin
      check(fences[f] == fence_expect[f],
            $sformatf("fence %0d is %h, expected %h", f, fences[f], fence_expect[f]));
    end
  endtask

  initial begin
    errors     = 0;
    cycle      = 0;
    done       = 1'b0;
    rst_n      = 1'b0;
    clear      = 1'b0;
    r_min      = 32'h3f80_0000;   // 1.0
    r_max      = 32'h4348_0000;   // 200.0
    load_start = 1'b0;
    beat_valid = 1'b0;
    beat       = '0;
    load_error = 1'b0;
    rd_en      = 1'b0;
    rd_addr    = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // REJECTION RULES
    push(32'h4000_0000, 32'h0000_0000, 32'h3f80_0000, 1);   // 2.0
    push(32'h3f00_0000, 32'h0000_0000, 32'h0000_0000, 0);   // 0.5 below r_min
    push(32'h3f80_0000, 32'h0000_0000, 32'h0000_0000, 0);   // 1.0 below last stored
    push(32'h4000_0000, Pi,            32'h0000_0000, 1);   // azimuth exactly pi
    push(32'h4000_0000, Pi + 1,        32'h0000_0000, 0);   // azimuth above pi
    push(32'h4040_0000, Pi | 32'h8000_0000, 32'hc120_0000, 1);  // azimuth -pi
    push(32'h4040_0000, 32'h0000_0000, Nan,           0);   // NaN Doppler
    push(Nan,           32'h0000_0000, 32'h0000_0000, 0);   // NaN range
    push(32'h4040_0000, Inf,           32'h0000_0000, 0);   // infinite azimuth
    push(32'h4348_0000, 32'h0000_0000, 32'h0000_0000, 1);   // 200.0 at r_max
    push(32'h4348_0001, 32'h0000_0000, 32'h0000_0000, 0);   // just above r_max
    send_list(0);
    check_list();

    // FENCES OVER A FULL LIST, RANDOM GAPS
    clear_list();
    begin
      real value;
      value = 1.5;
      for (int i = 0; i < 300; i++) begin
        if (i % 7 == 3) begin
          push(f32(value - 1.0), 32'h0, 32'h0, 0);   // out of order
        end else if (i < 257 + 40) begin
          push(f32(value), 32'h3e80_0000, f32(real'(i)), 1);
        end
        if (i % 5 == 0) value += 0.5;
      end
    end
    // The buffer holds 256, later detections are counted as rejected
    begin
      int kept;
      kept = 0;
      for (int i = 0; i < list_range.size(); i++) begin
        if (list_keep[i]) begin
          kept++;
          if (kept > 256) list_keep[i] = 0;
        end
      end
    end
    send_list(30);
    check_list();

    // READ ERROR MARKS THE LIST REJECTED
    clear_list();
    for (int i = 0; i < 10; i++) push(f32(2.0 + i), 32'h0, 32'h0, 1);
    send_list(0);
    @(posedge clk);
    load_error <= 1'b1;
    @(posedge clk);
    load_error <= 1'b0;
    @(posedge clk);
    check(stored == '0, "stored count after a read error");
    check(fences[0] == Inf, "fence after a read error");

    // CLEAR
    clear_list();
    for (int i = 0; i < 40; i++) push(f32(2.0 + i), 32'h0, 32'h0, 1);
    send_list(10);
    check_list();
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    check(stored == '0 && fences[0] == Inf && fences[1] == Inf, "state after clear");

    if (errors == 0) begin
      $display("TEST PASSED tb_det_store");
    end else begin
      $display("TEST FAILED tb_det_store with %0d errors", errors);
    end
    done = 1'b1;
    if (Standalone) $finish;
  end

endmodule
