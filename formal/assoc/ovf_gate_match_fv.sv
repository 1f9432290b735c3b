// Formal harness of the association matching at two clients of two slots each.
module ovf_gate_match_fv
  import ovf_pkg::*;
  import ovf_gate_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic [            1:0] client_clear_i,
  input logic [            1:0] pass_start_i,
  input logic [            3:0] slot_valid_i,
  input logic                   start_i,
  input logic                   client_i,
  input logic                   slot_reset_i,
  input logic [            1:0] slot_reset_slot_i,
  input logic                   list_ready_i,
  input logic [            1:0] list_slot_i,
  input logic                   list_filled_i,
  input ovf_list_word_t         list_data_i,
  input logic                   birth_i,
  input logic                   birth_client_i
);

  localparam ovf_cfg_t Cfg = '{
    Clients: 2,
    Tracks: 4,
    Detections: 4,
    Lanes: 8,
    DescQueueDepth: 2,
    ComplQueueDepth: 2,
    AxiAddrWidth: 40,
    AxiIdWidth: 4
  };

  localparam int unsigned CountWidth = $clog2(MaxProposals + 1);

  logic                     done;
  logic                     more;
  logic                     rescan;
  logic [    SlotWidth-1:0] rescan_slot;
  logic [   CountWidth-1:0] proposals;
  logic                     list_req;
  logic [    SlotWidth-1:0] list_slot;
  logic [ListWordWidth-1:0] list_word;
  logic                     pos_wr;
  logic [    SlotWidth-1:0] pos_slot;
  logic [ ListPosWidth-1:0] pos;
  logic [              3:0] holds;
  logic [              1:0] birth_next_valid;
  logic [     DetWidth-1:0] birth_next       [2];
  logic [DetCountWidth-1:0] taken            [2];
  logic [DetCountWidth-1:0] det_stored       [2];

  // Each client owns two slots
  logic [SlotWidth-1:0] first;
  logic [SlotWidth-1:0] last;

  assign first         = client_i ? SlotWidth'(2) : SlotWidth'(0);
  assign last          = client_i ? SlotWidth'(3) : SlotWidth'(1);
  assign det_stored[0] = DetCountWidth'(4);
  assign det_stored[1] = DetCountWidth'(4);

  ovf_gate_match #(
    .Cfg(Cfg)
  ) u_match (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .client_clear_i    (client_clear_i),
    .pass_start_i      (pass_start_i),
    .det_stored_i      (det_stored),
    .slot_valid_i      (slot_valid_i),
    .start_i           (start_i),
    .client_i          (ClientWidth'(client_i)),
    .first_i           (first),
    .last_i            (last),
    .done_o            (done),
    .more_o            (more),
    .rescan_o          (rescan),
    .rescan_slot_o     (rescan_slot),
    .proposals_o       (proposals),
    .slot_reset_i      (slot_reset_i),
    .slot_reset_slot_i (SlotWidth'(slot_reset_slot_i)),
    .list_ready_i      (list_ready_i),
    .list_slot_i       (SlotWidth'(list_slot_i)),
    .list_filled_i     (list_filled_i),
    .list_req_o        (list_req),
    .list_slot_o       (list_slot),
    .list_word_o       (list_word),
    .list_data_i       (list_data_i),
    .pos_wr_o          (pos_wr),
    .pos_slot_o        (pos_slot),
    .pos_o             (pos),
    .holds_o           (holds),
    .birth_i           (birth_i),
    .birth_client_i    (ClientWidth'(birth_client_i)),
    .birth_det_i       (birth_next[birth_client_i]),
    .birth_next_valid_o(birth_next_valid),
    .birth_next_o      (birth_next),
    .taken_o           (taken)
  );

  // STEPS OF ONE ENGINE
  // Steps run one at a time, so nothing else reaches the unit during an
  // ASSOC step. A list is scanned only for a slot that holds nothing, before
  // the first ASSOC step of a pass or as the rescan an ASSOC step asked for.
  // BIRTH steps follow the last ASSOC step of a
  // pass, and a PREDICT that drops a hold belongs to the next frame, whose
  // GATE pass starts before its first ASSOC step. List contents are free
  // apart from small distances, which are never NaN.
  logic       start_q = 1'b1;
  logic       busy_q;
  logic       step_client_q;
  logic [1:0] born_q;      // BIRTH steps have begun in this pass
  logic [1:0] predicted_q; // PREDICT has dropped a hold, the next pass follows
  logic [1:0] matching_q;  // ASSOC steps have begun in this pass
  logic [1:0] rescan_q;    // the last ASSOC step asked for a rescan
  logic [1:0] rescan_slot_q [2];

  always_ff @(posedge clk_i) start_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      step_client_q <= 1'b0;
    end else if (start_i) begin
      busy_q        <= 1'b1;
      step_client_q <= client_i;
    end else if (done) begin
      busy_q <= 1'b0;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_born
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        born_q[c]        <= 1'b0;
        predicted_q[c]   <= 1'b0;
        matching_q[c]    <= 1'b0;
        rescan_q[c]      <= 1'b0;
        rescan_slot_q[c] <= '0;
      end else if (pass_start_i[c] || client_clear_i[c]) begin
        born_q[c]      <= 1'b0;
        predicted_q[c] <= 1'b0;
        matching_q[c]  <= 1'b0;
        rescan_q[c]    <= 1'b0;
      end else begin
        if (start_i && client_i == 1'(c)) begin
          matching_q[c] <= 1'b1;
        end
        if (done && step_client_q == 1'(c)) begin
          rescan_q[c]      <= rescan;
          rescan_slot_q[c] <= rescan_slot[1:0];
        end else if (list_ready_i && list_slot_i[1] == 1'(c)) begin
          rescan_q[c] <= 1'b0;
        end
        if (birth_i && birth_client_i == 1'(c)) begin
          born_q[c] <= 1'b1;
        end
        if (slot_reset_i && slot_reset_slot_i[1] == 1'(c) && holds[slot_reset_slot_i]) begin
          predicted_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    assume (!start_i || (!busy_q && !born_q[client_i] && !predicted_q[client_i]));
    if (busy_q || start_i) begin
      assume (!slot_reset_i && !list_ready_i && !birth_i);
      assume (client_clear_i == '0 && pass_start_i == '0);
    end
    assume (!birth_i || birth_next_valid[birth_client_i]);
    assume (!list_ready_i || !holds[list_slot_i]);
    assume (!list_ready_i || !matching_q[list_slot_i[1]]
            || (rescan_q[list_slot_i[1]] && rescan_slot_q[list_slot_i[1]] == list_slot_i));
    for (int e = 0; e < WordEntries; e++) begin
      assume (list_data_i[e].key.addr < DetWidth'(4));
      assume (list_data_i[e].key.distance[31:3] == '0);
    end
  end

endmodule
