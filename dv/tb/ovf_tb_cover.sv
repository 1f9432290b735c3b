// Functional cover points of the top-level testbench.
module ovf_tb_cover
  import ovf_pkg::*, ovf_bus_pkg::*;
#(
    parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
    input logic         clk_i,
    input logic         rst_ni,
    input ovf_apb_req_t apb_req_i,
    input ovf_apb_rsp_t apb_rsp_i,
    input ovf_axi_req_t axi_req_i,
    input ovf_axi_rsp_t axi_rsp_i
);

  localparam int unsigned Clients = Cfg.Clients;
  localparam int unsigned Phases = 9;
  localparam logic [2:0] KindPredict = 3'd1;
  localparam real Pi = 3.1415927410125732;  // binary32 pi, 0x40490FDB

  // Binary32 words are widened to binary64 here, because $bitstoshortreal in
  // this simulator reads its argument as a binary64 pattern. Subnormals read
  // as zero.
  function automatic real binary32_value(logic [31:0] bits);
    logic [63:0] wide;
    if (bits[30:23] == '0) return 0.0;
    wide = {bits[31], 11'(bits[30:23]) + 11'd896, bits[22:0], 29'd0};
    if (bits[30:23] == '1) wide[62:52] = '1;
    return $bitstoreal(wide);
  endfunction

  typedef enum int {
    ErrAborted,
    ErrDescAddress,
    ErrDescRead,
    ErrDescField,
    ErrParam,
    ErrDetRead,
    ErrRejected,
    ErrNpd,
    ErrBelowRmin,
    ErrOutWrite,
    ErrBudget,
    ErrPartFault
  } error_e;

  typedef enum int {
    PhaseIdle,
    PhaseFetch,
    PhaseCheck,
    PhaseSetup,
    PhasePredict,
    PhaseAssociate,
    PhaseUpdate,
    PhaseBirth,
    PhaseDrain
  } phase_e;

  typedef enum int {
    ResetSoft,
    ResetHard
  } reset_e;

  typedef enum int {
    RefuseDisabled,
    RefuseSoftReset,
    RefuseQueueFull,
    RefuseReservation
  } refuse_e;

  typedef enum int {
    XferDescriptor,
    XferDetections,
    XferOutput
  } transfer_e;

  // COVERGROUPS
  // Every bin is named, because Verilator makes automatic bins of an enum
  // coverpoint over the whole int range instead of one per label.
  covergroup error_cg with function sample (int unsigned client, error_e error);
    cp_client: coverpoint client {bins index[] = {[0 : Clients - 1]};}
    cp_error: coverpoint error {
      bins aborted = {ErrAborted};
      bins desc_address = {ErrDescAddress};
      bins desc_read = {ErrDescRead};
      bins desc_field = {ErrDescField};
      bins param = {ErrParam};
      bins det_read = {ErrDetRead};
      bins rejected = {ErrRejected};
      bins npd = {ErrNpd};
      bins below_rmin = {ErrBelowRmin};
      bins out_write = {ErrOutWrite};
      bins budget = {ErrBudget};
      bins part_fault = {ErrPartFault};
    }
    client_error: cross cp_client, cp_error;
  endgroup

  covergroup reset_cg with function sample (reset_e kind, phase_e phase);
    cp_kind: coverpoint kind {bins soft_reset = {ResetSoft}; bins hard_reset = {ResetHard};}
    cp_phase: coverpoint phase {
      bins idle = {PhaseIdle};
      bins fetch = {PhaseFetch};
      bins check = {PhaseCheck};
      bins setup = {PhaseSetup};
      bins predict = {PhasePredict};
      bins associate = {PhaseAssociate};
      bins update = {PhaseUpdate};
      bins birth = {PhaseBirth};
      bins drain = {PhaseDrain};
    }
    kind_phase: cross cp_kind, cp_phase;
  endgroup

  covergroup refuse_cg with function sample (refuse_e cause);
    cp_cause: coverpoint cause {
      bins disabled = {RefuseDisabled};
      bins soft_reset = {RefuseSoftReset};
      bins queue_full = {RefuseQueueFull};
      bins reservation = {RefuseReservation};
    }
  endgroup

  // Kind 3 is the association step of either encoding name
  covergroup preempt_cg with function sample (logic [2:0] kind);
    cp_kind: coverpoint kind {
      bins setup = {3'd0};
      bins predict = {3'd1};
      bins gate = {3'd2};
      bins assoc = {3'd3};
      bins update = {3'd4};
      bins birth = {3'd5};
    }
  endgroup

  covergroup bus_error_cg with function sample (transfer_e transfer, logic [1:0] resp);
    cp_transfer: coverpoint transfer {
      bins descriptor = {XferDescriptor};
      bins detections = {XferDetections};
      bins output_write = {XferOutput};
    }
    cp_resp: coverpoint resp {bins slverr = {AxiRespSlverr}; bins decerr = {AxiRespDecerr};}
    transfer_resp: cross cp_transfer, cp_resp;
  endgroup

  covergroup ends_cg with function sample (int unsigned clients, int unsigned tracks,
                                           int unsigned detections);
    cp_clients: coverpoint clients {bins fewest = {1}; bins most = {4};}
    cp_tracks: coverpoint tracks {bins fewest = {64}; bins most = {512};}
    cp_detections: coverpoint detections {bins fewest = {256}; bins most = {1024};}
  endgroup

  error_cg     error_cov = new;
  reset_cg     reset_cov = new;
  refuse_cg    refuse_cov = new;
  preempt_cg   preempt_cov = new;
  bus_error_cg bus_error_cov = new;
  ends_cg      ends_cov = new;

  // PER-CLIENT PHASES AND EVENTS
  logic [Phases-1:0] phases       [Clients];
  logic [Phases-1:0] phases_q     [Clients];
  logic [       1:0] read_resp_q  [Clients];  // last error answer on the R channel
  logic              ends_sampled;
  bit                running;  // rst_ni was high at the last clock edge, 0 at power-on

  for (genvar c = 0; c < Clients; c++) begin : g_client
    logic       frame_busy;
    logic       fetching;
    logic       run_valid;
    logic       draining;
    logic       stepped_q;
    logic [2:0] kind_q;
    int         desc_read_errors;
    bit         desc_errored;  // the descriptor being read has had an error beat

    assign frame_busy = ovf_tb_top.u_dut.frame_busy[c];
    assign fetching   = ovf_tb_top.u_dut.g_client[c].u_frame_ctl.u_rd.desc_busy_o;
    assign run_valid  = ovf_tb_top.u_dut.g_client[c].u_frame_ctl.u_end.run_valid_i;
    assign draining   = ovf_tb_top.u_dut.g_client[c].u_frame_ctl.u_end.drain_valid_o;

    // Step kind of the running frame
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stepped_q <= 1'b0;
        kind_q    <= '0;
      end else if (!run_valid) begin
        stepped_q <= 1'b0;
      end else if (ovf_tb_top.u_dut.eng_step_start
                   && ovf_tb_top.u_dut.eng_step.client == ClientWidth'(c)) begin
        stepped_q <= 1'b1;
        kind_q    <= ovf_tb_top.u_dut.eng_step.kind;
      end
    end

    always_comb begin
      phases[c] = '0;
      phases[c][PhaseIdle] = !frame_busy;
      phases[c][PhaseFetch] = fetching;
      phases[c][PhaseCheck] = frame_busy && !fetching && !run_valid && !draining;
      phases[c][PhaseDrain] = draining;
      if (run_valid) begin
        unique case (stepped_q ? kind_q : 3'd0)
          3'd0: phases[c][PhaseSetup] = 1'b1;
          3'd1: phases[c][PhasePredict] = 1'b1;
          3'd2, 3'd3: phases[c][PhaseAssociate] = 1'b1;
          3'd4: phases[c][PhaseUpdate] = 1'b1;
          default: phases[c][PhaseBirth] = 1'b1;
        endcase
      end
    end

    // Completions and their error flags
    always @(posedge clk_i) begin
      ovf_compl_t entry;
      entry = ovf_tb_top.u_dut.compl_entry[c];
      if (!rst_ni) begin
        desc_read_errors = 0;
        desc_errored = 0;
      end else begin
        // One count for each descriptor with an error on any of its beats
        if (ovf_tb_top.u_dut.g_client[c].u_frame_ctl.u_rd.desc_beat_valid_o) begin
          if (ovf_tb_top.u_dut.g_client[c].u_frame_ctl.u_rd.desc_beat_index_o == '0)
            desc_errored = 0;
          if (ovf_tb_top.u_dut.g_client[c].u_frame_ctl.u_rd.desc_beat_error_o) begin
            bus_error_cov.sample(XferDescriptor, read_resp_q[c]);
            if (!desc_errored) desc_read_errors++;
            desc_errored = 1;
          end
        end
        if (ovf_tb_top.u_dut.load_error[c]) bus_error_cov.sample(XferDetections, read_resp_q[c]);

        if (ovf_tb_top.u_dut.compl_push[c]) begin
          unique case (entry.status)
            StatusAborted: error_cov.sample(c, ErrAborted);
            StatusParamError: error_cov.sample(c, ErrParam);
            StatusBudget: error_cov.sample(c, ErrBudget);
            StatusPartFault: error_cov.sample(c, ErrPartFault);
            StatusDescError: begin
              if (entry.tag != '0) begin
                error_cov.sample(c, ErrDescField);
              end else if (desc_read_errors > 0) begin
                error_cov.sample(c, ErrDescRead);
                desc_read_errors--;
              end else begin
                error_cov.sample(c, ErrDescAddress);
              end
            end
            default: ;
          endcase
          if (entry.det_read_error) error_cov.sample(c, ErrDetRead);
          if (entry.out_write_error) error_cov.sample(c, ErrOutWrite);
          if (entry.rejected != '0) error_cov.sample(c, ErrRejected);
          if (entry.npd_deleted != '0) error_cov.sample(c, ErrNpd);
          if (entry.below_rmin != '0) error_cov.sample(c, ErrBelowRmin);
        end

        if (ovf_tb_top.u_dut.soft_reset[c] && !ovf_tb_top.u_dut.soft_reset_busy[c]) begin
          for (int p = 0; p < Phases; p++) if (phases[c][p]) reset_cov.sample(ResetSoft, phase_e'(p));
        end
      end
    end
  end

  // RESETS
  always @(posedge clk_i) begin
    running <= rst_ni;
    for (int c = 0; c < Clients; c++) phases_q[c] <= phases[c];
  end

  always @(negedge rst_ni) begin
    if (running) begin
      for (int c = 0; c < Clients; c++) begin
        for (int p = 0; p < Phases; p++) if (phases_q[c][p]) reset_cov.sample(ResetHard, phase_e'(p));
      end
    end
  end

  // PUSHES REFUSED
  logic                   apb_write;
  logic [ApbDecodeWidth-1:0] apb_addr;
  int unsigned            page;
  logic                   push_attempt;

  assign apb_addr = apb_req_i.paddr[ApbDecodeWidth-1:0];
  assign page = int'(apb_addr[ApbDecodeWidth-1:12]);
  assign apb_write = apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite && apb_rsp_i.pready;
  assign push_attempt = apb_write && page >= 1 && page <= Clients && apb_addr[11:0] == RegDescHi;

  always @(posedge clk_i) begin
    if (rst_ni && push_attempt && apb_rsp_i.pslverr) begin
      if (!ovf_tb_top.u_dut.client_enable[page-1]) refuse_cov.sample(RefuseDisabled);
      else if (ovf_tb_top.u_dut.soft_reset_busy[page-1]) refuse_cov.sample(RefuseSoftReset);
      else if (ovf_tb_top.u_dut.desc_level[page-1] == 3'(Cfg.DescQueueDepth))
        refuse_cov.sample(RefuseQueueFull);
      else refuse_cov.sample(RefuseReservation);
    end
  end

  // PREEMPTION
  // A client preempted at a step boundary still requests its next step while
  // another client's step starts.
  logic [ClientWidth-1:0] last_client_q;
  logic                   last_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q  <= 1'b0;
      last_client_q <= '0;
    end else if (ovf_tb_top.u_dut.eng_step_start) begin
      if (last_valid_q && ovf_tb_top.u_dut.eng_step.client != last_client_q
          && ovf_tb_top.u_dut.step_valid[last_client_q])
        preempt_cov.sample(ovf_tb_top.u_dut.step_req[last_client_q].kind);
      last_valid_q  <= 1'b1;
      last_client_q <= ovf_tb_top.u_dut.eng_step.client;
    end
  end

  // AXI ERRORS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Clients; c++) read_resp_q[c] <= AxiRespOkay;
    end else if (axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r.resp[1]
                 && int'(axi_rsp_i.r.id) < Clients) begin
      read_resp_q[axi_rsp_i.r.id] <= axi_rsp_i.r.resp;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && axi_rsp_i.b_valid && axi_req_i.b_ready && axi_rsp_i.b.resp[1])
      bus_error_cov.sample(XferOutput, axi_rsp_i.b.resp);
  end

  // PARAMETER ENDS
  // A build counts once it has completed a frame.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ends_sampled <= 1'b0;
    end else if (!ends_sampled && ovf_tb_top.u_dut.compl_push != '0) begin
      ends_cov.sample(Cfg.Clients, Cfg.Tracks, Cfg.Detections);
      ends_sampled <= 1'b1;
    end
  end

  // SINGLE EVENTS
  logic                      desc_full;
  logic                      compl_full;
  logic                      others_busy;
  logic                      read_split;
  logic                      read_page_end;
  real                       azimuth_step;

  always_comb begin
    desc_full   = 1'b0;
    compl_full  = 1'b0;
    others_busy = 1'b0;
    read_split  = 1'b0;
    read_page_end = 1'b0;
    for (int c = 0; c < Clients; c++) begin
      desc_full  |= ovf_tb_top.u_dut.desc_level[c] == 3'(Cfg.DescQueueDepth);
      compl_full |= ovf_tb_top.u_dut.compl_level[c] == 3'(Cfg.ComplQueueDepth);
      others_busy |= ovf_tb_top.u_dut.frame_busy[c] && ClientWidth'(c) != ovf_tb_top.u_dut.commit_client;
      read_split |= ovf_tb_top.u_dut.rd_req_valid[c] && ovf_tb_top.u_dut.rd_req_ready[c]
                 && 13'(ovf_tb_top.u_dut.rd_req[c].addr[11:0])
                    + 13'({ovf_tb_top.u_dut.rd_req[c].beats, 3'b000}) > 13'h1000;
      read_page_end |= ovf_tb_top.u_dut.rd_req_valid[c] && ovf_tb_top.u_dut.rd_req_ready[c]
                    && ovf_tb_top.u_dut.rd_req[c].beats != 5'(AxiMaxBurstBeats)
                    && 13'(ovf_tb_top.u_dut.rd_req[c].addr[11:0])
                       + 13'({ovf_tb_top.u_dut.rd_req[c].beats, 3'b000}) == 13'h1000;
    end
    azimuth_step = binary32_value(ovf_tb_top.u_dut.res_req.z[1])
                 - binary32_value(ovf_tb_top.u_dut.res_req.h[1]);
  end

  c_desc_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) desc_full);

  c_compl_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) compl_full);

  c_repartition_while_others_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ovf_tb_top.u_dut.commit_valid && ovf_tb_top.u_dut.u_part_guard.commit_ok && others_busy);

  c_read_split_at_4kb :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_split);

  c_read_short_at_page_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_page_end);

  c_azimuth_across_plus_pi :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ovf_tb_top.u_dut.res_req_valid && azimuth_step > Pi);

  c_azimuth_across_minus_pi :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ovf_tb_top.u_dut.res_req_valid && azimuth_step < -Pi);

  c_predict_npd :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ovf_tb_top.u_dut.eng_done && ovf_tb_top.u_dut.eng_rsp.npd
    && ovf_tb_top.u_dut.eng_step.kind == KindPredict);

  c_predict_below_rmin :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ovf_tb_top.u_dut.eng_done && ovf_tb_top.u_dut.eng_rsp.below_rmin
    && ovf_tb_top.u_dut.eng_step.kind == KindPredict);

  // ASSOCIATION
  // List words reach the matching unit two cycles after their request.
  localparam int unsigned WordEntries = ovf_gate_pkg::WordEntries;
  localparam int unsigned ProposalLimit = 64;

  ovf_gate_pkg::ovf_list_word_t list_word;
  logic [1:0]                   list_read_q;
  logic                         list_truncated;
  logic                         detection_tie;
  logic                         track_tie;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) list_read_q <= '0;
    else list_read_q <= {list_read_q[0], ovf_tb_top.u_dut.u_gate.u_match.list_req_o};
  end

  // Entries past the end of a list hold stale words and are skipped
  always_comb begin
    logic ended;
    list_word = ovf_tb_top.u_dut.u_gate.u_match.list_data_i;
    list_truncated = 1'b0;
    detection_tie = 1'b0;
    ended = !list_read_q[1];
    for (int w = 0; w < WordEntries; w++) begin
      if (!ended) begin
        list_truncated |= list_word[w].last && list_word[w].truncated;
        if (w + 1 < WordEntries && !list_word[w].last)
          detection_tie |= list_word[w].key.distance == list_word[w+1].key.distance;
        ended = list_word[w].last;
      end
    end
    track_tie = ovf_tb_top.u_dut.u_gate.u_match.decide && ovf_tb_top.u_dut.u_gate.u_match.held_q
             && ovf_tb_top.u_dut.u_gate.u_match.offer_q.key.distance
                == ovf_tb_top.u_dut.u_gate.u_match.holder_q.distance;
  end

  c_assoc_proposal_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ovf_tb_top.u_dut.u_gate.u_match.done_o
    && ovf_tb_top.u_dut.u_gate.u_match.proposals_o == 7'(ProposalLimit));

  c_assoc_truncated_list :
  cover property (@(posedge clk_i) disable iff (!rst_ni) list_truncated);

  c_assoc_rescan :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ovf_tb_top.u_dut.u_gate.u_match.done_o && ovf_tb_top.u_dut.u_gate.u_match.rescan_o);

  c_tie_two_detections :
  cover property (@(posedge clk_i) disable iff (!rst_ni) detection_tie);

  c_tie_two_tracks :
  cover property (@(posedge clk_i) disable iff (!rst_ni) track_tie);

endmodule
