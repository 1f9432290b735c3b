module tb_fma;

  localparam int Latency = 4;
  localparam int MaxCyclesPerVector = 8;
  localparam int WatchdogSlack = 1000;
  localparam int ResetCycles = 5;
  localparam int MaxReports = 20;
  localparam int FieldCount = 7;

  logic clk;
  logic rst_n;
  logic valid_in;
  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] c;
  logic negate_product;
  logic negate_addend;
  logic valid_out;
  logic [31:0] result;
  logic [3:0] flags;

  ovf_fma u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .valid_i         (valid_in),
      .a_i             (a),
      .b_i             (b),
      .c_i             (c),
      .negate_product_i(negate_product),
      .negate_addend_i (negate_addend),
      .valid_o         (valid_out),
      .result_o        (result),
      .flags_o         (flags)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [1:0]  control;
    logic [31:0] result;
    logic [3:0]  flags;
  } vector_t;

  vector_t expected[$];
  int file;
  int vector_total;
  int driven;
  int checked;
  int mismatches;
  longint cycles;
  longint watchdog_limit;
  bit header_read;

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (header_read && cycles > watchdog_limit) begin
      $fatal(1, "watchdog: %0d cycles, %0d of %0d vectors checked", cycles, checked, vector_total);
    end
  end

  // CHECKER
  task automatic check_result();
    vector_t vector;

    if (expected.size() == 0) begin
      $fatal(1, "result without a pending vector");
    end
    vector = expected.pop_front();
    checked++;
    if (result !== vector.result || flags !== vector.flags) begin
      mismatches++;
      if (mismatches <= MaxReports) begin
        $display("MISMATCH a=%08x b=%08x c=%08x ctl=%0d got %08x/%x expected %08x/%x", vector.a,
                 vector.b, vector.c, vector.control, result, flags, vector.result, vector.flags);
      end
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && valid_out) begin
        check_result();
      end
    end
  end

  task automatic drive_idle();
    valid_in = 1'b0;
    a = 'x;
    b = 'x;
    c = 'x;
    negate_product = 1'bx;
    negate_addend = 1'bx;
    @(negedge clk);
  endtask

  task automatic drive_vector(input vector_t vector);
    valid_in = 1'b1;
    a = vector.a;
    b = vector.b;
    c = vector.c;
    {negate_product, negate_addend} = vector.control;
    expected.push_back(vector);
    driven++;
    @(negedge clk);
  endtask

  task automatic open_vectors(output int total);
    string path;

    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors=<file> given");
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    if ($fscanf(file, "%d\n", total) != 1 || total <= 0) begin
      $fatal(1, "bad vector count in %s", path);
    end
  endtask

  task automatic run_vectors();
    int idle;
    int fields;
    vector_t vector;

    for (int index = 0; index < vector_total; index++) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h\n",
          idle,
          vector.a,
          vector.b,
          vector.c,
          vector.control,
          vector.result,
          vector.flags
      );
      if (fields != FieldCount) begin
        $fatal(1, "vector %0d: read %0d of %0d fields", index, fields, FieldCount);
      end
      repeat (idle) drive_idle();
      drive_vector(vector);
    end
    drive_idle();
    if (!$feof(file)) begin
      int extra;
      if ($fscanf(file, "%h", extra) == 1) begin
        $fatal(1, "more vectors than the count of %0d, next field %h", vector_total, extra);
      end
    end
    $fclose(file);
  endtask

  initial begin
    cycles = 0;
    driven = 0;
    checked = 0;
    mismatches = 0;
    header_read = 1'b0;
    rst_n = 1'b0;
    valid_in = 1'b0;

    open_vectors(vector_total);
    watchdog_limit = 64'(vector_total) * 64'(MaxCyclesPerVector) + 64'(WatchdogSlack);
    header_read = 1'b1;

    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    run_vectors();
    repeat (Latency + 1) drive_idle();

    $display("fma: %0d vectors, %0d checked, %0d mismatches", vector_total, checked, mismatches);
    if (checked != vector_total || driven != vector_total || expected.size() != 0) begin
      $fatal(1, "checked %0d of %0d vectors", checked, vector_total);
    end
    if (mismatches != 0) begin
      $fatal(1, "%0d mismatches", mismatches);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
