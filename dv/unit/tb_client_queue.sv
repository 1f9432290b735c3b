// Unit testbench of the client queues: reservation, ordering and interrupt status.
module tb_client_queue;
  import ovf_pkg::*;

  localparam int unsigned WatchdogCycles = 100_000;
  localparam int unsigned ErrorLines = 19;
  localparam int unsigned RandomCycles = 20_000;
  localparam int unsigned Builds = 2;

  // Two builds see the same stimulus: the default depths and a small one
  localparam int unsigned DescDepths[Builds] = '{4, 2};
  localparam int unsigned ComplDepths[Builds] = '{4, 3};

  logic                               clk;
  logic                               rst_n;

  logic                               enable;
  logic                               soft_reset_busy;
  logic                               push_valid;
  ovf_desc_entry_t                    push_entry;
  logic                               desc_pop        [Builds];
  logic                               compl_push      [Builds];
  ovf_compl_t                         compl_entry;
  logic                               compl_pop;
  logic                               irq_enable;
  logic                               irq_clear;

  logic                               push_ok         [Builds];
  logic                               desc_valid      [Builds];
  ovf_desc_entry_t                    desc_entry      [Builds];
  logic                               compl_valid     [Builds];
  ovf_compl_t                         compl_head      [Builds];
  logic                               irq_status      [Builds];
  logic                               irq             [Builds];
  logic            [             2:0] desc_level      [Builds];
  logic            [             2:0] compl_level     [Builds];
  logic            [CounterWidth-1:0] frames          [Builds];

  for (genvar b = 0; b < Builds; b++) begin : g_build
    localparam ovf_cfg_t Cfg = '{
      Clients: 4,
      Tracks: 64,
      Detections: 256,
      Lanes: 8,
      DescQueueDepth: DescDepths[b],
      ComplQueueDepth: ComplDepths[b],
      AxiAddrWidth: 40,
      AxiIdWidth: 4
    };

    ovf_client_queue #(
      .Cfg(Cfg)
    ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .enable_i         (enable),
      .soft_reset_busy_i(soft_reset_busy),
      .push_valid_i     (push_valid),
      .push_entry_i     (push_entry),
      .push_ok_o        (push_ok[b]),
      .desc_valid_o     (desc_valid[b]),
      .desc_entry_o     (desc_entry[b]),
      .desc_pop_i       (desc_pop[b]),
      .compl_push_i     (compl_push[b]),
      .compl_entry_i    (compl_entry),
      .compl_valid_o    (compl_valid[b]),
      .compl_head_o     (compl_head[b]),
      .compl_pop_i      (compl_pop),
      .irq_enable_i     (irq_enable),
      .irq_clear_i      (irq_clear),
      .irq_status_o     (irq_status[b]),
      .irq_o            (irq[b]),
      .desc_level_o     (desc_level[b]),
      .compl_level_o    (compl_level[b]),
      .frames_o         (frames[b])
    );
  end

  // CLOCK, WATCHDOG AND ERRORS
  `include "ovf_tb_unit_common.svh"

  // MODEL
  ovf_desc_entry_t model_desc          [Builds] [$];
  ovf_compl_t      model_compl         [Builds] [$];
  int              model_flight        [Builds];
  bit              model_irq           [Builds];
  int              model_frames        [Builds];
  int              pushes_accepted     [Builds];
  int              pushes_refused      [Builds];
  int              reservation_refusals[Builds];

  function automatic bit model_push_ok(int b);
    return enable && !soft_reset_busy
        && model_desc[b].size() < int'(DescDepths[b])
        && model_desc[b].size() + model_flight[b] + model_compl[b].size() < int'(ComplDepths[b]);
  endfunction

  // Compare the outputs with the model, then apply this cycle's inputs to it
  task automatic check_and_step();
    for (int b = 0; b < Builds; b++) begin
      automatic bit ok = model_push_ok(b);
      if (push_ok[b] != ok)
        fail($sformatf("build %0d push_ok %0d, expected %0d", b, push_ok[b], ok));
      if (desc_valid[b] != (model_desc[b].size() > 0)) fail($sformatf("build %0d desc_valid", b));
      if (model_desc[b].size() > 0 && desc_entry[b] != model_desc[b][0])
        fail($sformatf("build %0d descriptor head", b));
      if (compl_valid[b] != (model_compl[b].size() > 0))
        fail($sformatf(
             "build %0d compl_valid %0d model %0d flight %0d lvl %0d",
             b,
             compl_valid[b],
             model_compl[b].size(),
             model_flight[b],
             compl_level[b]
             ));
      if (model_compl[b].size() > 0 && compl_head[b] != model_compl[b][0])
        fail($sformatf("build %0d completion head", b));
      if (irq_status[b] != model_irq[b]) fail($sformatf("build %0d irq status", b));
      if (irq[b] != (model_irq[b] && irq_enable)) fail($sformatf("build %0d irq", b));
      if (int'(desc_level[b]) != model_desc[b].size()) fail($sformatf("build %0d desc level", b));
      if (int'(compl_level[b]) != model_compl[b].size())
        fail($sformatf("build %0d compl level", b));
      if (frames[b] != 32'(model_frames[b])) fail($sformatf("build %0d frames", b));

      if (push_valid) begin
        if (ok) begin
          model_desc[b].push_back(push_entry);
          pushes_accepted[b]++;
        end else begin
          pushes_refused[b]++;
          if (enable && !soft_reset_busy && model_desc[b].size() < int'(DescDepths[b]))
            reservation_refusals[b]++;
        end
      end
      if (desc_pop[b]) begin
        void'(model_desc[b].pop_front());
        model_flight[b]++;
      end
      // A pop sees the queue as it was before this cycle's push
      if (compl_pop && model_compl[b].size() > 0) begin
        void'(model_compl[b].pop_front());
      end
      if (compl_push[b]) begin
        model_compl[b].push_back(compl_entry);
        model_flight[b]--;
        model_frames[b]++;
        model_irq[b] = 1'b1;
      end else if (irq_clear) begin
        model_irq[b] = 1'b0;
      end
    end
  endtask

  // STIMULUS
  int unsigned push_pct = 40;
  int unsigned pop_pct = 20;
  int unsigned done_pct = 20;
  int unsigned read_pct = 20;

  task automatic random_inputs();
    push_valid = ($urandom_range(99) < push_pct);
    push_entry = ovf_desc_entry_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    compl_entry = ovf_compl_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    compl_pop = ($urandom_range(99) < read_pct);
    irq_clear = ($urandom_range(9) == 0);
    if ($urandom_range(49) == 0) irq_enable = !irq_enable;
    if ($urandom_range(99) == 0) enable = !enable;
    if ($urandom_range(199) == 0) soft_reset_busy = !soft_reset_busy;
    for (int b = 0; b < Builds; b++) begin
      desc_pop[b]   = desc_valid[b] && ($urandom_range(99) < pop_pct);
      // A frame may complete in the cycle its descriptor is taken
      compl_push[b] = (model_flight[b] > 0 || desc_pop[b]) && ($urandom_range(99) < done_pct);
    end
  endtask

  task automatic quiet_inputs();
    push_valid = 1'b0;
    compl_pop  = 1'b0;
    irq_clear  = 1'b0;
    for (int b = 0; b < Builds; b++) begin
      desc_pop[b]   = 1'b0;
      compl_push[b] = 1'b0;
    end
  endtask

  task automatic cycle_step();
    #1;
    check_and_step();
    @(negedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    enable = 1'b0;
    soft_reset_busy = 1'b0;
    irq_enable = 1'b0;
    push_entry = '0;
    compl_entry = '0;
    quiet_inputs();
    for (int b = 0; b < Builds; b++) begin
      model_flight[b] = 0;
      model_irq[b] = 1'b0;
      model_frames[b] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Disabled client refuses
    push_valid = 1'b1;
    cycle_step();
    if (pushes_refused[0] != 1) fail("disabled push accepted");

    // Fill, take every descriptor, and find the queue empty but refusing
    enable = 1'b1;
    for (int k = 0; k < 6; k++) begin
      push_entry.addr = 64'(k);
      cycle_step();
    end
    push_valid = 1'b0;
    for (int k = 0; k < 4; k++) begin
      for (int b = 0; b < Builds; b++) desc_pop[b] = desc_valid[b];
      cycle_step();
    end
    quiet_inputs();
    // The small build has room for one more, the default build has none
    if (desc_valid[0] || push_ok[0]) fail("no reservation refusal");
    if (desc_valid[1] || !push_ok[1]) fail("small build refused a push it has room for");
    push_valid = 1'b1;
    cycle_step();
    push_valid = 1'b0;

    // Completion and clear in the same cycle leave the status set
    irq_enable = 1'b1;
    irq_clear  = 1'b1;
    for (int b = 0; b < Builds; b++) compl_push[b] = 1'b1;
    cycle_step();
    quiet_inputs();
    for (int b = 0; b < Builds; b++) begin
      if (!irq_status[b] || !irq[b]) fail("clear beat the completion");
    end
    irq_clear = 1'b1;
    cycle_step();
    quiet_inputs();
    $display("directed cases checked");

    // Random traffic
    for (int k = 0; k < int'(RandomCycles); k++) begin
      random_inputs();
      cycle_step();
    end

    // Reset in the middle empties everything
    quiet_inputs();
    rst_n = 1'b0;
    for (int b = 0; b < Builds; b++) begin
      model_desc[b].delete();
      model_compl[b].delete();
      model_flight[b] = 0;
      model_irq[b] = 1'b0;
      model_frames[b] = 0;
    end
    @(negedge clk);
    rst_n = 1'b1;
    cycle_step();

    for (int b = 0; b < Builds; b++) begin
      $display("build %0d: %0d pushes accepted, %0d refused, %0d refused only by the reservation",
               b, pushes_accepted[b], pushes_refused[b], reservation_refusals[b]);
      if (reservation_refusals[b] < 10) fail("reservation rule hardly exercised");
    end

    finish_test();
  end

endmodule
