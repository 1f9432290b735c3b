// Formal harness of the association matching at clients of two slots each.
module ovf_gate_match_fv
  import ovf_pkg::*;
  import ovf_gate_pkg::*;
#(
  parameter int unsigned Clients = 2
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic [          Clients-1:0] client_clear_i,
  input logic [          Clients-1:0] pass_start_i,
  input logic [        2*Clients-1:0] slot_valid_i,
  input logic                         start_i,
  input logic [  $clog2(Clients)-1:0] client_i,
  input logic                         slot_reset_i,
  input logic [$clog2(2*Clients)-1:0] slot_reset_slot_i,
  input logic                         list_ready_i,
  input logic [$clog2(2*Clients)-1:0] list_slot_i,
  input logic                         list_filled_i,
  input ovf_list_word_t               list_data_i,
  input logic                         birth_i,
  input logic [  $clog2(Clients)-1:0] birth_client_i
);

  localparam int unsigned Tracks     = 2 * Clients;
  localparam int unsigned ClientBits = $clog2(Clients);
  localparam int unsigned SlotBits   = $clog2(Tracks);

  localparam ovf_cfg_t Cfg = '{
    Clients: Clients,
    Tracks: Tracks,
    Detections: 4,
    Lanes: 8,
    DescQueueDepth: 2,
    ComplQueueDepth: 2,
    AxiAddrWidth: 40,
    AxiIdWidth: 4
  };

  localparam int unsigned CountWidth = $clog2(MaxProposals + 1);

  logic                     ending;
  logic                     done;
  logic                     more;
  logic                     rescan;
  logic [    SlotWidth-1:0] rescan_slot;
  logic [   CountWidth-1:0] proposals;
  logic [      Clients-1:0] first_req;
  logic [    SlotWidth-1:0] first_slot       [Clients];
  logic [ListWordWidth-1:0] first_word       [Clients];
  logic                     list_req;
  logic [    SlotWidth-1:0] list_slot;
  logic [ListWordWidth-1:0] list_word;
  logic                     pos_wr;
  logic [    SlotWidth-1:0] pos_slot;
  logic [ ListPosWidth-1:0] pos;
  logic [       Tracks-1:0] holds;
  logic [      Clients-1:0] birth_next_valid;
  logic [     DetWidth-1:0] birth_next       [Clients];
  logic [DetCountWidth-1:0] taken            [Clients];
  logic [DetCountWidth-1:0] det_stored       [Clients];

  // Client c owns slots 2c and 2c + 1
  logic [SlotWidth-1:0] first [Clients];
  logic [SlotWidth-1:0] last  [Clients];

  for (genvar c = 0; c < Clients; c++) begin : g_part
    assign first[c]      = SlotWidth'(2 * c);
    assign last[c]       = SlotWidth'(2 * c + 1);
    assign det_stored[c] = DetCountWidth'(4);
  end

  function automatic logic [ClientBits-1:0] owner(input logic [SlotBits-1:0] slot);
    return slot[SlotBits-1:1];
  endfunction

  ovf_gate_match #(
    .Cfg(Cfg)
  ) u_match (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .client_clear_i    (client_clear_i),
    .pass_start_i      (pass_start_i),
    .det_stored_i      (det_stored),
    .slot_valid_i      (slot_valid_i),
    .first_i           (first),
    .last_i            (last),
    .start_i           (start_i),
    .client_i          (ClientWidth'(client_i)),
    .ending_o          (ending),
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
    .first_req_o       (first_req),
    .first_slot_o      (first_slot),
    .first_word_o      (first_word),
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
  // Steps run one at a time, so no slot reset, list or birth of another
  // step reaches the unit during an ASSOC step. start_i is the engine's
  // accept, which comes one cycle after the previous step ended at the
  // earliest, and neither it nor a list comes in the first cycle after
  // reset, before the unit has copied the partitions. The frame control of
  // the step's client starts a pass or clears the client only between its
  // steps, but every other client can start a pass or be cleared in any
  // cycle. A list is scanned only for a slot that holds nothing, before
  // the first ASSOC step of a pass or as the rescan an ASSOC step asked
  // for. BIRTH steps follow the last ASSOC step of a pass, and a PREDICT
  // that drops a hold belongs to the next frame, whose GATE pass starts
  // before its first ASSOC step. List contents are free apart from small
  // distances, which are never NaN.
  logic                  start_q = 1'b1;
  logic                  settled_q;     // the unit's partition copy is loaded
  logic                  busy_q;
  logic [ClientBits-1:0] step_client_q;
  logic [   Clients-1:0] born_q;       // BIRTH steps have begun in this pass
  logic [   Clients-1:0] predicted_q;  // PREDICT has dropped a hold, the next pass follows
  logic [   Clients-1:0] matching_q;   // ASSOC steps have begun in this pass
  logic [   Clients-1:0] rescan_q;     // the last ASSOC step asked for a rescan
  logic [  SlotBits-1:0] rescan_slot_q [Clients];
  logic [ClientBits-1:0] step_client;

  assign step_client = start_i ? client_i : step_client_q;

  always_ff @(posedge clk_i) start_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      step_client_q <= '0;
    end else if (start_i) begin
      busy_q        <= 1'b1;
      step_client_q <= client_i;
    end else if (done) begin
      busy_q <= 1'b0;
    end
  end

  for (genvar c = 0; c < Clients; c++) begin : g_born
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
        if (start_i && client_i == ClientBits'(c)) begin
          matching_q[c] <= 1'b1;
        end
        if (done && step_client_q == ClientBits'(c)) begin
          rescan_q[c]      <= rescan;
          rescan_slot_q[c] <= rescan_slot[SlotBits-1:0];
        end else if (list_ready_i && owner(list_slot_i) == ClientBits'(c)) begin
          rescan_q[c] <= 1'b0;
        end
        if (birth_i && birth_client_i == ClientBits'(c)) begin
          born_q[c] <= 1'b1;
        end
        if (slot_reset_i && owner(slot_reset_slot_i) == ClientBits'(c)
            && holds[slot_reset_slot_i]) begin
          predicted_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    assume (!start_i || (settled_q && !busy_q && !born_q[client_i] && !predicted_q[client_i]));
    assume (!list_ready_i || settled_q);
    if (busy_q || start_i) begin
      assume (!slot_reset_i && !list_ready_i && !birth_i);
      assume (!client_clear_i[step_client] && !pass_start_i[step_client]);
    end
    assume (!birth_i || birth_next_valid[birth_client_i]);
    assume (!list_ready_i || !holds[list_slot_i]);
    assume (!list_ready_i || !matching_q[owner(list_slot_i)]
            || (rescan_q[owner(list_slot_i)] && rescan_slot_q[owner(list_slot_i)] == list_slot_i));
    for (int e = 0; e < WordEntries; e++) begin
      assume (list_data_i[e].key.addr < DetWidth'(4));
      assume (list_data_i[e].key.distance[31:3] == '0);
    end
  end

  // INDUCTION INVARIANTS
  // The unit's state tied to the harness and to the shadow holds of the
  // one-to-one checker. All but the harness flags have a concurrent form
  // of the same name in the unit (a_ prefix) or in the checker (_a suffix),
  // so simulation checks them too. Slot s belongs to client s / 2.
  localparam logic [2:0] StateIdle     = 3'd0;
  localparam logic [2:0] StateEmpty    = 3'd1;
  localparam logic [2:0] StateListWait = 3'd2;
  localparam logic [2:0] StatePropose  = 3'd3;
  localparam logic [2:0] StateHoldWait = 3'd4;
  localparam logic [2:0] StateDecide   = 3'd5;
  localparam logic [2:0] StateEnd      = 3'd6;

  // Holder entries, and the same with a write still on its way applied
  ovf_holder_t holder_store [Clients][4];
  ovf_holder_t holder_now   [Clients][4];

  for (genvar c = 0; c < Clients; c++) begin : g_store
    for (genvar d = 0; d < 4; d++) begin : g_entry
      assign holder_store[c][d] = u_match.g_holder[c].u_holder.g_array.mem_q[d];
      assign holder_now[c][d]   = (u_match.wr_pending_q && u_match.client_q == ClientBits'(c)
                                   && u_match.wr_addr_q == 2'(d))
                                ? u_match.wr_data_q : holder_store[c][d];
    end
  end

  logic [           2:0] state;
  logic [ClientBits-1:0] client;
  logic                  proposing;
  logic                  prefetching;
  logic [  SlotBits-1:0] slot;
  logic [  SlotBits-1:0] prefetch_slot;
  logic [           1:0] offer_addr;
  logic [   Clients-1:0] held_free;  // no birth and no dropped hold since the pass start

  assign state         = 3'(u_match.state_q);
  assign client        = u_match.client_q;
  assign proposing     = state inside {StateListWait, StatePropose, StateHoldWait, StateDecide};
  assign prefetching   = u_match.prefetch_q != 2'd0;
  assign slot          = u_match.slot_q[SlotBits-1:0];
  assign prefetch_slot = u_match.prefetch_slot_q[SlotBits-1:0];
  assign offer_addr    = u_match.offer_q.key.addr[1:0];
  assign held_free     = ~born_q & ~predicted_q;

  logic harness_agrees;
  logic write_in_hold_wait;
  logic no_prefetch_between_steps;
  logic rescan_ends_step;
  logic proposer_alone;
  logic prefetch_in_partition;
  logic prefetch_free;
  logic resume_holds_none;
  logic offer_held_bit;
  logic offer_stored;
  logic holder_read;
  logic holder_kept;
  logic held_named;
  logic held_distinct;
  logic free_not_holding;
  logic search_current;
  logic shadow_stored;
  logic stored_shadow;

  always_comb begin
    // Harness flags
    harness_agrees = (busy_q == (state != StateIdle)) && state != 3'd7;
    if (busy_q) begin
      harness_agrees &= step_client_q == client && matching_q[client] && held_free[client]
                     && u_match.last_q == SlotWidth'(2 * client + 1)
                     && u_match.lower_q == {Tracks{1'b1}} << (2 * client);
    end
    for (int c = 0; c < Clients; c++) begin
      if (!matching_q[c] && !born_q[c]) begin
        harness_agrees &= u_match.held_bits_q[c] == '0;
      end
      if (u_match.resume_valid_q[c]) begin
        harness_agrees &= matching_q[c] && (busy_q && client == ClientBits'(c) || !rescan_q[c]);
      end
    end

    // Step sequence
    write_in_hold_wait        = !u_match.wr_pending_q || state == StateHoldWait;
    no_prefetch_between_steps = !(state inside {StateIdle, StateEmpty})
                             || (!prefetching && u_match.next_word_q == 2'd0);
    rescan_ends_step          = !u_match.rescan_q
                             || (state inside {StateIdle, StateEnd} && !u_match.resume_valid_q[client]);

    // Slot roles
    proposer_alone = 1'b1;
    if (proposing) begin
      proposer_alone = u_match.slot_q[8:SlotBits] == '0 && owner(slot) == client
                    && !u_match.holds_q[slot]
                    && !u_match.free_q[slot] && !u_match.resume_valid_q[client]
                    && !(prefetching && prefetch_slot == slot);
    end

    prefetch_in_partition = 1'b1;
    prefetch_free         = 1'b1;
    if (prefetching) begin
      prefetch_in_partition = !(state inside {StateIdle, StateEmpty})
                           && u_match.prefetch_slot_q[8:SlotBits] == '0
                           && owner(prefetch_slot) == client
                           && !(u_match.resume_valid_q[client]
                                && u_match.resume_slot_q[client] == u_match.prefetch_slot_q);
      prefetch_free = !u_match.holds_q[prefetch_slot] && !u_match.free_q[prefetch_slot];
    end

    resume_holds_none = 1'b1;
    for (int c = 0; c < Clients; c++) begin
      if (u_match.resume_valid_q[c]) begin
        resume_holds_none &= u_match.resume_slot_q[c][8:SlotBits] == '0
                          && owner(u_match.resume_slot_q[c][SlotBits-1:0]) == ClientBits'(c)
                          && !u_match.holds_q[u_match.resume_slot_q[c][SlotBits-1:0]]
                          && !u_match.free_q[u_match.resume_slot_q[c][SlotBits-1:0]]
                          && (client != ClientBits'(c) || state inside {StateIdle, StateEnd});
      end
    end

    free_not_holding = (u_match.free_q & u_match.holds_q) == '0;

    // Registered free slot search of each client. The result of the step's
    // client is not read in the cycle after a step start took a slot.
    search_current = 1'b1;
    for (int c = 0; c < Clients; c++) begin
      if (settled_q) begin
        harness_agrees &= u_match.part_first_q[c] == first[c] && u_match.part_last_q[c] == last[c];
      end else begin
        harness_agrees &= !busy_q && u_match.free_q == '0 && u_match.free_ok == '0;
      end
      if (u_match.start_taken_q && client == ClientBits'(c)) begin
        search_current &= state == StateListWait;
      end else if (u_match.free_q[2*c]) begin
        search_current &= u_match.free_ok[c] && u_match.free_index[c] == SlotBits'(2 * c);
      end else if (u_match.free_q[2*c+1]) begin
        search_current &= u_match.free_ok[c] && u_match.free_index[c] == SlotBits'(2 * c + 1);
      end else begin
        search_current &= !u_match.free_ok[c];
      end
    end

    // Offer and holder read
    offer_held_bit = !(state inside {StateHoldWait, StateDecide})
                  || u_match.held_q == u_match.held_bits_q[client][offer_addr];
    holder_read    = state != StateHoldWait
                  || ovf_holder_t'(u_match.hold_rdata[client]) == holder_store[client][offer_addr];
    holder_kept    = !(state == StateDecide && u_match.held_q)
                  || u_match.holder_q == holder_store[client][offer_addr];

    // List words only name stored detections
    offer_stored = u_match.offer_q.key.addr[9:2] == '0;
    for (int e = 0; e < WordEntries; e++) begin
      offer_stored &= u_match.word_q[e].key.addr[9:2] == '0
                   && u_match.prefetch_word_q[e].key.addr[9:2] == '0
                   && u_match.next_word_q_data[e].key.addr[9:2] == '0;
    end

    // Held detections and their holders
    held_named    = 1'b1;
    held_distinct = 1'b1;
    stored_shadow = 1'b1;
    for (int c = 0; c < Clients; c++) begin
      for (int d = 0; d < 4; d++) begin
        if (held_free[c] && u_match.held_bits_q[c][d]) begin
          held_named &= holder_now[c][d].slot[8:SlotBits] == '0
                     && owner(holder_now[c][d].slot[SlotBits-1:0]) == ClientBits'(c)
                     && u_match.holds_q[holder_now[c][d].slot[SlotBits-1:0]];
          for (int e = d + 1; e < 4; e++) begin
            if (u_match.held_bits_q[c][e]) begin
              held_distinct &= holder_now[c][d].slot != holder_now[c][e].slot;
            end
          end
          stored_shadow &= u_match.u_one_to_one_check.owned_q[holder_now[c][d].slot[SlotBits-1:0]]
                        && u_match.u_one_to_one_check.client_q[holder_now[c][d].slot[SlotBits-1:0]]
                           == ClientWidth'(c)
                        && u_match.u_one_to_one_check.det_q[holder_now[c][d].slot[SlotBits-1:0]]
                           == DetWidth'(d);
        end
      end
    end

    shadow_stored = 1'b1;
    for (int s = 0; s < Tracks; s++) begin
      if (u_match.u_one_to_one_check.owned_q[s]) begin
        shadow_stored &= u_match.u_one_to_one_check.client_q[s] == ClientWidth'(s >> 1)
                      && u_match.u_one_to_one_check.det_q[s][9:2] == '0
                      && u_match.held_bits_q[s >> 1][u_match.u_one_to_one_check.det_q[s][1:0]]
                      && holder_now[s >> 1][u_match.u_one_to_one_check.det_q[s][1:0]].slot
                         == SlotWidth'(s);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (harness_agrees);
      assert (write_in_hold_wait);
      assert (no_prefetch_between_steps);
      assert (rescan_ends_step);
      assert (proposer_alone);
      assert (prefetch_in_partition);
      assert (prefetch_free);
      assert (resume_holds_none);
      assert (free_not_holding);
      assert (search_current);
      assert (offer_held_bit);
      assert (offer_stored);
      assert (holder_read);
      assert (holder_kept);
      assert (held_named);
      assert (held_distinct);
      assert (shadow_stored);
      assert (stored_shadow);
    end
  end

endmodule
