// Proof harness of the scheduler at three clients.
module ovf_sched_formal
  import ovf_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic [15:0] quantum_i,
  input logic [ 3:0] weight0_i,
  input logic [ 3:0] weight1_i,
  input logic [ 3:0] weight2_i,
  input logic [ 2:0] has_work_i,
  input logic [ 2:0] client_clear_i,
  input logic [ 2:0] step_valid_i,
  input ovf_step_e   kind0_i,
  input ovf_step_e   kind1_i,
  input ovf_step_e   kind2_i,
  input logic        fin_drain_i,
  input logic        list_busy_i,
  input logic        eng_hold_i,
  input logic        eng_done_i,
  input logic [15:0] done_cycles_i
);

  localparam ovf_cfg_t Cfg = '{
      Clients: 3,
      Tracks: 64,
      Detections: 256,
      Lanes: 8,
      DescQueueDepth: 4,
      ComplQueueDepth: 4,
      AxiAddrWidth: 40,
      AxiIdWidth: 4
  };

  logic          [             3:0] weight       [3];
  ovf_step_req_t                    step_req     [3];
  logic          [             2:0] step_grant;
  logic          [             2:0] step_done;
  ovf_step_rsp_t                    step_rsp;
  logic                             eng_valid;
  ovf_step_req_t                    eng_req;
  logic                             eng_ready;
  logic                             eng_accept;
  ovf_step_rsp_t                    eng_rsp;
  logic          [CounterWidth-1:0] engine_cycles[3];

  assign weight[0] = weight0_i;
  assign weight[1] = weight1_i;
  assign weight[2] = weight2_i;

  ovf_step_e                        kind         [3];

  assign kind[0] = kind0_i;
  assign kind[1] = kind1_i;
  assign kind[2] = kind2_i;

  for (genvar c = 0; c < 3; c++) begin : g_req
    always_comb begin
      step_req[c]        = '0;
      step_req[c].client = ClientWidth'(c);
      step_req[c].kind   = kind[c];
    end
  end

  always_comb begin
    eng_rsp        = '0;
    eng_rsp.cycles = done_cycles_i;
  end

  ovf_sched #(
    .Cfg(Cfg)
  ) u_sched (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .quantum_i      (quantum_i),
    .weight_i       (weight),
    .has_work_i     (has_work_i),
    .client_clear_i (client_clear_i),
    .step_valid_i   (step_valid_i),
    .step_req_i     (step_req),
    .step_grant_o   (step_grant),
    .step_done_o    (step_done),
    .step_rsp_o     (step_rsp),
    .eng_valid_o    (eng_valid),
    .eng_req_o      (eng_req),
    .eng_ready_i    (eng_ready),
    .eng_accept_o   (eng_accept),
    .fin_drain_i    (fin_drain_i),
    .list_busy_i    (list_busy_i),
    .eng_done_i     (eng_done_i),
    .eng_rsp_i      (eng_rsp),
    .engine_cycles_o(engine_cycles)
  );

  // ENVIRONMENT
  // The finish drain and the list write may hold a step back in any cycle,
  // the engine may refuse an offer in any cycle, and a client may withdraw a
  // step that was not granted in any cycle. A client is cleared
  // only while it requests no step, because its frame has stopped by then.
  logic started_q = 1'b0;
  logic busy_q;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      if (eng_valid && eng_ready) begin
        busy_q <= 1'b1;
      end else if (eng_done_i) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign eng_ready = !busy_q && !eng_hold_i;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (!eng_done_i || busy_q);
    // The engine counts a step from one and saturates, so any length is taken
    assume (done_cycles_i != '0);
    assume ((step_valid_i & ~has_work_i) == '0);
    assume ((step_valid_i & client_clear_i) == '0);
    assume (quantum_i != '0);
    assume (weight0_i != '0 && weight1_i != '0 && weight2_i != '0);
  end

  // The gate unit sees the same accept as the engine
  always_comb begin
    if (rst_ni) begin
      assert (eng_accept == (eng_valid && eng_ready));
    end
  end

endmodule
