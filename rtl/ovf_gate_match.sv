// Deferred-acceptance matching of ASSOC steps over the candidate lists.
module ovf_gate_match
  import ovf_pkg::*;
  import ovf_gate_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                                clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic [             Cfg.Clients-1:0] client_clear_i,
  input  logic [             Cfg.Clients-1:0] pass_start_i,
  input  logic [           DetCountWidth-1:0] det_stored_i   [Cfg.Clients],
  input  logic [              Cfg.Tracks-1:0] slot_valid_i,
  input  logic [               SlotWidth-1:0] first_i        [Cfg.Clients],
  input  logic [               SlotWidth-1:0] last_i         [Cfg.Clients],

  // Steps, started as the engine accepts them
  input  logic                                start_i,
  input  logic [             ClientWidth-1:0] client_i,
  output logic                                ending_o,       // done_o follows
  output logic                                done_o,
  output logic                                more_o,
  output logic                                rescan_o,
  output logic [               SlotWidth-1:0] rescan_slot_o,
  output logic [           ProposalWidth-1:0] proposals_o,

  // Slot events of the other steps
  input  logic                                slot_reset_i,
  input  logic [               SlotWidth-1:0] slot_reset_slot_i,
  input  logic                                list_ready_i,
  input  logic [               SlotWidth-1:0] list_slot_i,
  input  logic                                list_filled_i,

  // List store, read data two cycles after the request. The first read of
  // a step is offered for every client and issued with the accept outside.
  output logic [             Cfg.Clients-1:0] first_req_o,
  output logic [               SlotWidth-1:0] first_slot_o   [Cfg.Clients],
  output logic [           ListWordWidth-1:0] first_word_o   [Cfg.Clients],
  output logic                                list_req_o,
  output logic [               SlotWidth-1:0] list_slot_o,
  output logic [           ListWordWidth-1:0] list_word_o,
  input  ovf_list_word_t                      list_data_i,

  // Held list position of each slot
  output logic                                pos_wr_o,
  output logic [               SlotWidth-1:0] pos_slot_o,
  output logic [            ListPosWidth-1:0] pos_o,

  output logic [              Cfg.Tracks-1:0] holds_o,

  // Births
  input  logic                                birth_i,
  input  logic [             ClientWidth-1:0] birth_client_i,
  input  logic [                DetWidth-1:0] birth_det_i,
  output logic [             Cfg.Clients-1:0] birth_next_valid_o,
  output logic [                DetWidth-1:0] birth_next_o   [Cfg.Clients],
  output logic [           DetCountWidth-1:0] taken_o        [Cfg.Clients]
);

  localparam int unsigned Clients     = Cfg.Clients;
  localparam int unsigned Tracks      = Cfg.Tracks;
  localparam int unsigned Detections  = Cfg.Detections;
  localparam int unsigned DetAddrBits = $clog2(Detections);
  localparam int unsigned ClientBits  = (Clients > 1) ? $clog2(Clients) : 1;
  localparam int unsigned SlotBits    = $clog2(Tracks);
  localparam int unsigned HolderWidth = $bits(ovf_holder_t);
  localparam int unsigned CountWidth  = ProposalWidth;

  typedef enum logic [1:0] {
    PrefetchNone,
    PrefetchIssued,
    PrefetchArrive,
    PrefetchReady
  } prefetch_state_e;

  typedef enum logic [2:0] {
    MatchIdle,
    MatchEmpty,
    MatchListWait,
    MatchPropose,
    MatchHoldWait,
    MatchDecide,
    MatchEnd
  } match_state_e;

  // Only the index bits in use are read
  if (ClientBits < ClientWidth) begin : g_upper_client
    logic [2*(ClientWidth-ClientBits)-1:0] unused_client;

    assign unused_client = {client_i[ClientWidth-1:ClientBits],
                            birth_client_i[ClientWidth-1:ClientBits]};
  end

  if (SlotBits < SlotWidth) begin : g_upper_slot
    logic [2*(SlotWidth-SlotBits)-1:0] unused_slot;

    assign unused_slot = {slot_reset_slot_i[SlotWidth-1:SlotBits], list_slot_i[SlotWidth-1:SlotBits]};
  end

  if (DetAddrBits < DetWidth) begin : g_upper_det
    logic [DetWidth-DetAddrBits-1:0] unused_det;

    assign unused_det = birth_det_i[DetWidth-1:DetAddrBits];
  end

  // STEP REGISTERS
  match_state_e            state_q;
  logic [ClientBits-1:0]   client_q;
  logic [SlotWidth-1:0]    last_q;
  logic [Tracks-1:0]       lower_q;       // slots at or above the partition start
  logic [SlotWidth-1:0]    slot_q;        // proposer
  logic [ListPosWidth-1:0] pos_q;         // its entry on offer
  ovf_list_word_t          word_q;        // list word holding that entry
  ovf_entry_t              offer_q;
  logic                    held_q;        // the offered detection has a holder
  ovf_holder_t             holder_q;
  logic [CountWidth-1:0]   count_q;
  logic                    more_q;
  logic                    wr_pending_q;  // holder write moved past a read
  logic [DetAddrBits-1:0]  wr_addr_q;
  ovf_holder_t             wr_data_q;
  logic                    rescan_q;
  logic [SlotWidth-1:0]    rescan_slot_q;

  // Resume point of each client's proposal chain across steps
  logic [Clients-1:0]      resume_valid_q;
  logic [SlotWidth-1:0]    resume_slot_q [Clients];
  logic [ListPosWidth-1:0] resume_pos_q  [Clients];

  // SLOT BITS
  logic [Tracks-1:0] free_q;     // a fresh list waits to propose
  logic [Tracks-1:0] holds_q;

  // Next free slot and its first list word, read while a chain runs, and
  // the proposer's next list word
  prefetch_state_e   prefetch_q;
  logic [SlotWidth-1:0] prefetch_slot_q;
  ovf_list_word_t    prefetch_word_q;
  prefetch_state_e   next_word_q;
  ovf_list_word_t    next_word_q_data;

  // PARTITIONS
  // A commit changes a partition only while its client is idle, so this
  // copy is never one cycle late at a step start.
  logic [SlotWidth-1:0] part_first_q [Clients];
  logic [SlotWidth-1:0] part_last_q  [Clients];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_first_q <= '{default: '0};
      part_last_q  <= '{default: '0};
    end else begin
      part_first_q <= first_i;
      part_last_q  <= last_i;
    end
  end

  // LOWEST FREE SLOT OF EACH CLIENT
  // Each client's search runs on the next state of the free bits. Its
  // lowest slot in every group of 32 is registered, and the lowest group is
  // picked from those flops in the cycle that reads the result, so a step
  // start and every list request see the same cycle's updates as a search
  // registered whole. The unit inputs that update the free bits only reach
  // a 32-bit search. The partition mask comes from a compare of the upper
  // slot bits per group and a short shift inside the group.
  localparam int unsigned GroupBits      = 5;
  localparam int unsigned Groups         = (Tracks + (1 << GroupBits) - 1) >> GroupBits;
  localparam int unsigned GroupWidth     = (Groups > 1) ? (1 << GroupBits) : Tracks;
  localparam int unsigned GroupIndexBits = (GroupWidth > 1) ? $clog2(GroupWidth) : 1;
  localparam int unsigned SearchWidth    = Groups * GroupWidth;

  logic [Tracks-1:0]         free_next;
  logic [Tracks-1:0]         free_search;
  logic [Tracks-1:0]         part_lower    [Clients];
  logic [Tracks-1:0]         part_upper    [Clients];
  logic [Groups-1:0]         group_found_q [Clients];
  logic [GroupIndexBits-1:0] group_index_q [Clients][Groups];
  logic [Clients-1:0]        free_ok;
  logic [SlotBits-1:0]       free_index    [Clients];

  for (genvar c = 0; c < Clients; c++) begin : g_part
    logic [(1 << GroupBits)-1:0]    low_mask;
    logic [(1 << GroupBits)-1:0]    high_mask;
    logic [SlotWidth-GroupBits-1:0] first_group;
    logic [SlotWidth-GroupBits-1:0] last_group;
    logic [Tracks-1:0]              search_free;
    logic [SearchWidth-1:0]         search_bits;
    logic [Groups-1:0]              group_found;
    logic [GroupIndexBits-1:0]      group_index [Groups];

    assign first_group = part_first_q[c][SlotWidth-1:GroupBits];
    assign last_group  = part_last_q[c][SlotWidth-1:GroupBits];
    assign low_mask    = {(1 << GroupBits){1'b1}} << part_first_q[c][GroupBits-1:0];
    assign high_mask   = {(1 << GroupBits){1'b1}} >> ~part_last_q[c][GroupBits-1:0];

    for (genvar g = 0; g < Groups; g++) begin : g_range
      for (genvar b = 0; b < (1 << GroupBits) && g * (1 << GroupBits) + b < Tracks; b++) begin : g_bit
        if (g == 0) begin : g_first
          assign part_lower[c][b] = first_group == '0 && low_mask[b];
        end else begin : g_later
          assign part_lower[c][g*(1<<GroupBits)+b] = (32'(first_group) < g)
                                                  || (32'(first_group) == g && low_mask[b]);
        end
        if (g == (1 << (SlotWidth - GroupBits)) - 1) begin : g_top
          assign part_upper[c][g*(1<<GroupBits)+b] = 32'(last_group) == g && high_mask[b];
        end else begin : g_below
          assign part_upper[c][g*(1<<GroupBits)+b] = (32'(last_group) > g)
                                                  || (32'(last_group) == g && high_mask[b]);
        end
      end
    end

    // Group search
    assign search_free = free_search & slot_valid_i & part_lower[c] & part_upper[c];
    assign search_bits = SearchWidth'(search_free);

    for (genvar g = 0; g < Groups; g++) begin : g_group
      ovf_prio_enc #(
        .Width      (GroupWidth),
        .IndexWidth (GroupIndexBits)
      ) u_group_enc (
        .bits_i  (search_bits[g*GroupWidth+:GroupWidth]),
        .mask_i  ('1),
        .valid_o (group_found[g]),
        .index_o (group_index[g])
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_found_q[c] <= '0;
        group_index_q[c] <= '{default: '0};
      end else begin
        group_found_q[c] <= group_found;
        group_index_q[c] <= group_index;
      end
    end

    // Group pick
    if (Groups > 1) begin : g_pick
      logic [SlotBits-GroupBits-1:0] pick;

      ovf_prio_enc #(
        .Width      (Groups),
        .IndexWidth (SlotBits - GroupBits)
      ) u_group_pick (
        .bits_i  (group_found_q[c]),
        .mask_i  ('1),
        .valid_o (free_ok[c]),
        .index_o (pick)
      );

      assign free_index[c] = {pick, group_index_q[c][pick]};
    end else begin : g_one_group
      assign free_ok[c]    = group_found_q[c][0];
      assign free_index[c] = SlotBits'(group_index_q[c][0]);
    end
  end

  // The start cycle reads the result of the client just accepted, every
  // other cycle the one of the step's client.
  logic [ClientBits-1:0] start_client;
  logic                  start_free_ok;
  logic [SlotBits-1:0]   start_index;
  logic                  step_free_ok;
  logic [SlotBits-1:0]   step_index;

  assign start_client  = client_i[ClientBits-1:0];
  assign start_free_ok = free_ok[start_client];
  assign start_index   = free_index[start_client];
  assign step_free_ok  = free_ok[client_q];
  assign step_index    = free_index[client_q];

  // START
  logic start_resume;

  assign start_resume = start_i && resume_valid_q[start_client];

  // HELD BITS
  logic [Detections-1:0] held_bits_q [Clients];
  logic [DetAddrBits-1:0] offer_addr;
  logic                   offer_held;

  // HOLDER STORES
  logic                   hold_rd;
  logic                   hold_wr;
  logic [DetAddrBits-1:0] hold_addr;
  ovf_holder_t            hold_wdata;
  logic [HolderWidth-1:0] hold_rdata [Clients];

  // DECISION
  ovf_entry_t      first_offer;
  ovf_entry_t      next_offer;
  logic            wins;
  logic            displaces;
  logic            same_word;
  logic            step_full;
  logic [ListPosWidth-1:0] next_pos;
  logic [ListPosWidth-1:0] holder_next_pos;

  // The first offer of a word is read as the word arrives
  assign first_offer = list_data_i[pos_q[WordPosWidth-1:0]];
  assign next_pos   = pos_q + 1'b1;
  assign next_offer = word_q[next_pos[WordPosWidth-1:0]];
  assign same_word  = next_pos[WordPosWidth-1:0] != '0;
  assign step_full  = count_q + 1'b1 == CountWidth'(MaxProposals);
  assign holder_next_pos = holder_q.pos + 1'b1;

  assign wins      = !held_q || holder_lt(offer_q.key.distance, slot_q,
                                          holder_q.distance, holder_q.slot);
  assign displaces = held_q && wins;

  // The next offer is read here for a refused proposer whose next entry
  // sits in the same word, so a refusal costs two cycles.
  logic decide_same;
  logic decide_displaced;
  logic decide_find;
  logic decide_rescan;
  logic [SlotWidth-1:0] decide_rescan_slot;

  always_comb begin
    decide_same        = 1'b0;
    decide_displaced   = 1'b0;
    decide_find        = 1'b0;
    decide_rescan      = 1'b0;
    decide_rescan_slot = slot_q;
    if (!wins) begin
      if (!offer_q.last) begin
        decide_same = 1'b1;
      end else if (offer_q.truncated) begin
        decide_rescan = 1'b1;
      end else begin
        decide_find = 1'b1;
      end
    end else if (displaces) begin
      if (!holder_q.last) begin
        decide_displaced = 1'b1;
      end else if (holder_q.truncated) begin
        decide_rescan      = 1'b1;
        decide_rescan_slot = holder_q.slot;
      end else begin
        decide_find = 1'b1;
      end
    end else begin
      decide_find = 1'b1;
    end
  end

  logic decide;
  logic go_same;
  logic go_find;
  logic start_take;          // a step starts on the lowest free slot
  logic start_taken_q;
  logic step_take;
  logic find_prefetched;     // the prefetched word is at hand
  logic find_issued;         // the prefetched word arrives next cycle
  logic find_new;            // no prefetch, the lowest free slot is read
  logic prefetch_issue;
  ovf_list_word_t prefetch_word;
  logic bypass;
  logic word_has_last;
  logic next_word_issue;
  logic next_word_now;       // the next word is at hand
  logic next_word_soon;      // the next word arrives next cycle
  ovf_list_word_t next_word;

  assign decide  = state_q == MatchDecide;
  assign go_same = decide && decide_same && !step_full;
  assign go_find = decide && decide_find && !step_full;

  assign prefetch_word   = (prefetch_q == PrefetchReady) ? prefetch_word_q : list_data_i;
  assign find_prefetched = go_find && prefetch_q inside {PrefetchArrive, PrefetchReady};
  assign find_issued     = go_find && prefetch_q == PrefetchIssued;
  assign find_new        = go_find && prefetch_q == PrefetchNone && step_free_ok;

  // The list port is idle while a proposal waits for its holder. The search
  // leaves out the slot taken by a step start, to keep the accept off the
  // search, so its result is one cycle late in the cycle after that start.
  // The prefetch waits for one cycle then, and its word still arrives
  // before the first decision.
  assign start_take     = start_i && !start_resume && start_free_ok;
  assign prefetch_issue = prefetch_q == PrefetchNone && step_free_ok && !start_taken_q
                       && state_q inside {MatchListWait, MatchPropose, MatchHoldWait};
  assign step_take      = find_new || prefetch_issue;

  // Only the last word of a list holds an entry marked last
  always_comb begin
    word_has_last = 1'b0;
    for (int e = 0; e < WordEntries; e++) begin
      word_has_last |= word_q[e].last;
    end
  end

  assign next_word_issue = next_word_q == PrefetchNone && state_q == MatchHoldWait
                        && !prefetch_issue && !word_has_last;
  assign next_word       = (next_word_q == PrefetchReady) ? next_word_q_data : list_data_i;
  assign next_word_now   = go_same && !same_word
                        && next_word_q inside {PrefetchArrive, PrefetchReady};
  assign next_word_soon  = go_same && !same_word && next_word_q == PrefetchIssued;

  // First read of a step for each client: its resume point or its lowest
  // free slot, from flops and the group pick
  for (genvar c = 0; c < Clients; c++) begin : g_first_read
    assign first_req_o[c]  = resume_valid_q[c] || free_ok[c];
    assign first_slot_o[c] = resume_valid_q[c] ? resume_slot_q[c] : SlotWidth'(free_index[c]);
    assign first_word_o[c] = resume_valid_q[c] ? ListWordWidth'(resume_pos_q[c] >> WordPosWidth)
                                               : '0;
  end

  // Later reads: the next word of the proposer, a displaced holder's word
  // or the first word of the lowest free slot
  always_comb begin
    list_req_o  = 1'b0;
    list_slot_o = slot_q;
    list_word_o = ListWordWidth'(next_pos >> WordPosWidth);
    if (step_take) begin
      list_req_o  = 1'b1;
      list_slot_o = SlotWidth'(step_index);
      list_word_o = '0;
    end else if (next_word_issue) begin
      list_req_o  = 1'b1;
      list_word_o = ListWordWidth'((pos_q >> WordPosWidth) + 1'b1);
    end else if (go_same && !same_word && next_word_q == PrefetchNone) begin
      list_req_o  = 1'b1;
    end else if (decide && decide_displaced && !step_full) begin
      list_req_o  = 1'b1;
      list_slot_o = holder_q.slot;
      list_word_o = ListWordWidth'(holder_next_pos >> WordPosWidth);
    end
  end

  // Holder reads of the offered detection. A win whose next offer is read
  // in the same cycle writes one cycle later, and a read of the detection
  // just won takes the written holder instead of the store.
  logic                   hold_rd_now;
  logic [DetAddrBits-1:0] hold_rd_addr;
  logic                   wr_now;
  logic                   wr_later;
  ovf_entry_t             read_offer;

  always_comb begin
    hold_rd_now = 1'b0;
    read_offer  = first_offer;
    if (state_q == MatchPropose) begin
      hold_rd_now = 1'b1;
    end else if (go_same && same_word) begin
      hold_rd_now = 1'b1;
      read_offer  = next_offer;
    end else if (find_prefetched) begin
      hold_rd_now = 1'b1;
      read_offer  = prefetch_word[0];
    end else if (next_word_now) begin
      hold_rd_now = 1'b1;
      read_offer  = next_word[0];
    end
  end

  assign hold_rd_addr = read_offer.key.addr[DetAddrBits-1:0];
  assign wr_later     = decide && wins && hold_rd_now;
  assign wr_now       = (decide && wins && !hold_rd_now) || wr_pending_q;
  assign bypass       = decide && wins && hold_rd_now
                     && hold_rd_addr == offer_q.key.addr[DetAddrBits-1:0];

  assign hold_rd    = hold_rd_now;
  assign hold_wr    = wr_now;
  assign hold_addr  = wr_now ? (wr_pending_q ? wr_addr_q : offer_q.key.addr[DetAddrBits-1:0])
                             : hold_rd_addr;
  assign hold_wdata = wr_pending_q ? wr_data_q : '{
    slot:      slot_q,
    distance:  offer_q.key.distance,
    pos:       pos_q,
    last:      offer_q.last,
    truncated: offer_q.truncated
  };

  assign offer_addr = hold_rd_addr;
  assign offer_held = held_bits_q[client_q][offer_addr];

  for (genvar c = 0; c < Clients; c++) begin : g_holder
    ovf_sram_1p #(
      .Depth (Detections),
      .Width (HolderWidth)
    ) u_holder (
      .clk_i   (clk_i),
      .req_i   ((hold_rd || hold_wr) && client_q == ClientBits'(c)),
      .we_i    (hold_wr),
      .addr_i  (hold_addr),
      .wdata_i (hold_wdata),
      .wmask_i ('1),
      .rdata_o (hold_rdata[c])
    );
  end

  // STEP SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= MatchIdle;
      client_q        <= '0;
      last_q          <= '0;
      lower_q         <= '0;
      slot_q          <= '0;
      pos_q           <= '0;
      word_q          <= '0;
      offer_q         <= '0;
      held_q          <= 1'b0;
      holder_q        <= '0;
      count_q         <= '0;
      more_q          <= 1'b0;
      wr_pending_q    <= 1'b0;
      wr_addr_q       <= '0;
      wr_data_q       <= '0;
      rescan_q        <= 1'b0;
      rescan_slot_q   <= '0;
      start_taken_q   <= 1'b0;
      prefetch_q      <= PrefetchNone;
      prefetch_slot_q <= '0;
      prefetch_word_q <= '0;
      next_word_q      <= PrefetchNone;
      next_word_q_data <= '0;
    end else begin
      // Holder data of a read two cycles back
      if (state_q == MatchHoldWait) begin
        holder_q <= ovf_holder_t'(hold_rdata[client_q]);
        if (wr_pending_q && wr_addr_q == offer_q.key.addr[DetAddrBits-1:0]) begin
          holder_q <= wr_data_q;
        end
      end
      if (hold_rd_now) begin
        held_q  <= offer_held || bypass;
        offer_q <= read_offer;
      end

      wr_pending_q <= wr_later;
      if (wr_later) begin
        wr_addr_q <= offer_q.key.addr[DetAddrBits-1:0];
        wr_data_q <= hold_wdata;
      end

      start_taken_q <= start_take;

      // Prefetch of the lowest free slot
      unique case (prefetch_q)
        PrefetchNone: begin
          if (prefetch_issue) begin
            prefetch_q      <= PrefetchIssued;
            prefetch_slot_q <= SlotWidth'(step_index);
          end
        end
        PrefetchIssued: prefetch_q <= PrefetchArrive;
        PrefetchArrive: begin
          prefetch_q      <= PrefetchReady;
          prefetch_word_q <= list_data_i;
        end
        default: ;
      endcase
      if (find_prefetched || find_issued || state_q == MatchEnd) begin
        prefetch_q <= PrefetchNone;
      end

      // Prefetch of the proposer's next word, dropped with its proposer
      unique case (next_word_q)
        PrefetchNone: begin
          if (next_word_issue) begin
            next_word_q <= PrefetchIssued;
          end
        end
        PrefetchIssued: next_word_q <= PrefetchArrive;
        PrefetchArrive: begin
          next_word_q      <= PrefetchReady;
          next_word_q_data <= list_data_i;
        end
        default: ;
      endcase
      if ((decide && !(go_same && same_word)) || state_q == MatchEnd) begin
        next_word_q <= PrefetchNone;
      end

      unique case (state_q)
        // The first list word is read in the accept cycle, one cycle ahead
        // of the step start.
        MatchIdle: begin
          if (start_i) begin
            client_q <= start_client;
            last_q   <= part_last_q[start_client];
            lower_q  <= part_lower[start_client];
            count_q  <= '0;
            more_q   <= 1'b0;
            rescan_q <= 1'b0;
            if (start_resume) begin
              slot_q  <= resume_slot_q[start_client];
              pos_q   <= resume_pos_q[start_client];
              state_q <= MatchListWait;
            end else if (start_free_ok) begin
              slot_q  <= SlotWidth'(start_index);
              pos_q   <= '0;
              state_q <= MatchListWait;
            end else begin
              state_q <= MatchEmpty;
            end
          end
        end

        // The engine ends a step one cycle after its start at the earliest
        MatchEmpty: begin
          state_q <= MatchEnd;
        end

        MatchListWait: begin
          state_q <= MatchPropose;
        end

        MatchPropose: begin
          word_q  <= list_data_i;
          state_q <= MatchHoldWait;
        end

        MatchHoldWait: begin
          state_q <= MatchDecide;
        end

        MatchDecide: begin
          count_q <= count_q + 1'b1;
          if (decide_rescan) begin
            rescan_q      <= 1'b1;
            rescan_slot_q <= decide_rescan_slot;
            more_q        <= 1'b1;
            state_q       <= MatchEnd;
          end else if (step_full) begin
            more_q  <= !decide_find || step_free_ok || prefetch_q != PrefetchNone;
            state_q <= MatchEnd;
          end else if (decide_same) begin
            pos_q   <= next_pos;
            if (same_word) begin
              state_q <= MatchHoldWait;
            end else if (next_word_now) begin
              word_q  <= next_word;
              state_q <= MatchHoldWait;
            end else if (next_word_soon) begin
              state_q <= MatchPropose;
            end else begin
              state_q <= MatchListWait;
            end
          end else if (decide_displaced) begin
            slot_q  <= holder_q.slot;
            pos_q   <= holder_next_pos;
            state_q <= MatchListWait;
          end else if (find_prefetched) begin
            slot_q  <= prefetch_slot_q;
            pos_q   <= '0;
            word_q  <= prefetch_word;
            state_q <= MatchHoldWait;
          end else if (find_issued) begin
            slot_q  <= prefetch_slot_q;
            pos_q   <= '0;
            state_q <= MatchPropose;
          end else if (find_new) begin
            slot_q  <= SlotWidth'(step_index);
            pos_q   <= '0;
            state_q <= MatchListWait;
          end else begin
            state_q <= MatchEnd;
          end
        end

        default: begin
          state_q <= MatchIdle;
        end
      endcase
    end
  end

  // The last decision of a step is known in its own cycle
  logic decide_end;

  assign decide_end = decide_rescan || step_full
                   || !(decide_same || decide_displaced
                        || (decide_find && (prefetch_q != PrefetchNone || step_free_ok)));

  assign ending_o      = (decide && decide_end) || state_q == MatchEmpty;
  assign done_o        = state_q == MatchEnd;
  assign more_o        = more_q;
  assign rescan_o      = rescan_q;
  assign rescan_slot_o = rescan_slot_q;
  assign proposals_o   = count_q;

  // RESUME POINTS
  logic [SlotWidth-1:0]    save_slot;
  logic [ListPosWidth-1:0] save_pos;
  logic                    save_valid;

  always_comb begin
    save_valid = 1'b0;
    save_slot  = slot_q;
    save_pos   = next_pos;
    if (decide && step_full && !decide_rescan) begin
      save_valid = decide_same || decide_displaced;
      if (decide_displaced) begin
        save_slot = holder_q.slot;
        save_pos  = holder_next_pos;
      end
    end
  end

  for (genvar c = 0; c < Clients; c++) begin : g_resume
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        resume_valid_q[c] <= 1'b0;
        resume_slot_q[c]  <= '0;
        resume_pos_q[c]   <= '0;
      end else if (pass_start_i[c] || client_clear_i[c]) begin
        resume_valid_q[c] <= 1'b0;
      end else if (start_i && start_client == ClientBits'(c)) begin
        resume_valid_q[c] <= 1'b0;
      end else if (decide && step_full && client_q == ClientBits'(c)) begin
        resume_valid_q[c] <= save_valid;
        resume_slot_q[c]  <= save_slot;
        resume_pos_q[c]   <= save_pos;
      end
    end
  end

  // SLOT BIT UPDATES
  logic [SlotBits-1:0] reset_index;
  logic [SlotBits-1:0] list_index;
  logic [SlotBits-1:0] win_index;
  logic [SlotBits-1:0] lose_index;
  logic                take_free;

  assign reset_index = slot_reset_slot_i[SlotBits-1:0];
  assign list_index  = list_slot_i[SlotBits-1:0];
  assign win_index   = slot_q[SlotBits-1:0];
  assign lose_index  = holder_q.slot[SlotBits-1:0];
  assign take_free   = start_take || step_take;

  // A GATE list written behind its step end can land in the cycle in which
  // another client's step resets a slot, so every source writes its own bit.
  logic give_back;

  assign give_back = state_q == MatchEnd && prefetch_q != PrefetchNone;

  // The search reads every update but the take of a step start
  always_comb begin
    free_next   = free_q;
    free_search = free_q;
    if (start_take) begin
      free_next[start_index] = 1'b0;
    end
    if (step_take) begin
      free_next[step_index]   = 1'b0;
      free_search[step_index] = 1'b0;
    end
    if (give_back) begin
      free_next[prefetch_slot_q[SlotBits-1:0]]   = 1'b1;
      free_search[prefetch_slot_q[SlotBits-1:0]] = 1'b1;
    end
    if (list_ready_i) begin
      free_next[list_index]   = list_filled_i;
      free_search[list_index] = list_filled_i;
    end
    if (slot_reset_i) begin
      free_next[reset_index]   = 1'b0;
      free_search[reset_index] = 1'b0;
    end
  end

  // A slot that is no longer valid drops its fresh list here, so the search
  // needs no valid bits. A slot becomes valid again only by a birth, which
  // resets its bit first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q  <= '0;
      holds_q <= '0;
    end else begin
      free_q <= free_next & slot_valid_i;

      if (decide && displaces) begin
        holds_q[lose_index] <= 1'b0;
      end
      if (decide && wins) begin
        holds_q[win_index] <= 1'b1;
      end
      if (slot_reset_i) begin
        holds_q[reset_index] <= 1'b0;
      end
    end
  end

  assign holds_o    = holds_q;
  assign pos_wr_o   = decide && wins;
  assign pos_slot_o = slot_q;
  assign pos_o      = pos_q;

  // HELD BITS AND BIRTH CANDIDATES
  // A born detection is marked as held too, so the birth encoder moves past
  // it without a cursor.
  logic [DetAddrBits-1:0] birth_addr;
  logic [ClientBits-1:0]  birth_client;

  assign birth_addr   = birth_det_i[DetAddrBits-1:0];
  assign birth_client = birth_client_i[ClientBits-1:0];

  // One decoder marks the held or born detection of the step's client
  logic                   mark;
  logic [ClientBits-1:0]  mark_client;
  logic [DetAddrBits-1:0] mark_addr;
  logic [Detections-1:0]  mark_bits;

  assign mark        = (decide && wins && !held_q) || birth_i;
  assign mark_client = birth_i ? birth_client : client_q;
  assign mark_addr   = birth_i ? birth_addr : offer_q.key.addr[DetAddrBits-1:0];
  assign mark_bits   = Detections'(1) << mark_addr;

  for (genvar c = 0; c < Clients; c++) begin : g_held
    logic mark_own;

    assign mark_own = mark && mark_client == ClientBits'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_bits_q[c] <= '0;
        taken_o[c]     <= '0;
      end else if (pass_start_i[c] || client_clear_i[c]) begin
        held_bits_q[c] <= '0;
        taken_o[c]     <= '0;
      end else if (mark_own) begin
        held_bits_q[c] <= held_bits_q[c] | mark_bits;
        taken_o[c]     <= taken_o[c] + 1'b1;
      end
    end

    ovf_gate_birth #(
      .Cfg (Cfg)
    ) u_birth (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .held_i   (held_bits_q[c]),
      .stored_i (det_stored_i[c]),
      .valid_o  (birth_next_valid_o[c]),
      .next_o   (birth_next_o[c])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_start_idle: assert property (start_i |-> state_q == MatchIdle);
  a_end_announced: assert property (ending_o |=> done_o);
  a_end_after_ending: assert property (done_o |-> $past(ending_o));
  a_proposer_holds_none: assert property (decide |-> !holds_q[win_index]);
  a_one_holder: assert property (decide && displaces |-> holder_q.slot != slot_q
                                 && holds_q[lose_index]);
  a_holder_key_falls: assert property (decide && displaces
                                       |-> holder_lt(offer_q.key.distance, slot_q,
                                                     holder_q.distance, holder_q.slot));
  a_one_pointer_step: assert property (decide && decide_same && !step_full |=> pos_q == $past(pos_q) + 1'b1
                                       && slot_q == $past(slot_q));
  a_displaced_step: assert property (decide && decide_displaced && !step_full
                                     |=> slot_q == $past(holder_q.slot)
                                     && pos_q == $past(holder_q.pos) + 1'b1);
  a_holder_in_partition: assert property (decide && held_q |-> lower_q[holder_q.slot[SlotBits-1:0]]
                                          && holder_q.slot <= last_q);
  a_list_sorted: assert property (go_same && same_word |-> key_lt(offer_q.key, next_offer.key));
  a_offer_stored: assert property (state_q == MatchDecide
                                   |-> 32'(offer_q.key.addr) < 32'(det_stored_i[client_q]));
  a_step_bound: assert property (32'(count_q) <= MaxProposals);
  a_birth_unheld: assert property (birth_i |-> !held_bits_q[birth_client][birth_addr]);
  a_one_mark: assert property (!(birth_i && decide));
  a_one_step_writer: assert property ($onehot0({give_back, take_free}));
  a_reset_not_listed: assert property (!(list_ready_i && slot_reset_i && list_index == reset_index));
  a_reset_not_matched: assert property (!(slot_reset_i && decide));
  a_free_not_holding: assert property ((free_q & holds_q) == '0);
  a_one_holder_port_use: assert property (!(hold_rd_now && wr_now));
  a_one_list_read: assert property (!(prefetch_issue && next_word_issue));
  a_next_word_of_proposer: assert property (next_word_now |-> next_word[0].key.addr != offer_q.key.addr);
  a_searched_valid: assert property (start_take |-> slot_valid_i[start_index]);
  a_step_searched_valid: assert property (step_take |-> slot_valid_i[step_index]);
  a_step_partition: assert property (state_q != MatchIdle
                                     |-> lower_q == part_lower[client_q]
                                     && last_q == part_last_q[client_q]);
  a_prefetch_free: assert property (prefetch_q != PrefetchNone |-> !free_q[prefetch_slot_q[SlotBits-1:0]]
                                    && !holds_q[prefetch_slot_q[SlotBits-1:0]]);

  // Invariants of the one-to-one proof
  logic proposing;

  assign proposing = state_q inside {MatchListWait, MatchPropose, MatchHoldWait, MatchDecide};

  a_write_in_hold_wait: assert property (wr_pending_q |-> state_q == MatchHoldWait);
  a_no_prefetch_between_steps: assert property (state_q inside {MatchIdle, MatchEmpty}
                                                |-> prefetch_q == PrefetchNone
                                                && next_word_q == PrefetchNone);
  a_rescan_ends_step: assert property (rescan_q |-> state_q inside {MatchIdle, MatchEnd}
                                       && !resume_valid_q[client_q]);
  a_proposer_alone: assert property (proposing |-> lower_q[win_index] && slot_q <= last_q
                                     && !holds_q[win_index] && !free_q[win_index]
                                     && !resume_valid_q[client_q]
                                     && !(prefetch_q != PrefetchNone && prefetch_slot_q == slot_q));
  a_prefetch_in_partition: assert property (prefetch_q != PrefetchNone
                                            |-> !(state_q inside {MatchIdle, MatchEmpty})
                                            && lower_q[prefetch_slot_q[SlotBits-1:0]]
                                            && prefetch_slot_q <= last_q
                                            && !(resume_valid_q[client_q]
                                                 && resume_slot_q[client_q] == prefetch_slot_q));
  a_offer_held_bit: assert property (state_q inside {MatchHoldWait, MatchDecide}
                                     |-> held_q == held_bits_q[client_q][offer_q.key.addr[DetAddrBits-1:0]]);

  // Registered results against a direct search of the free bits, apart
  // from the slot that a step start has just taken
  for (genvar c = 0; c < Clients; c++) begin : g_search_check
    logic                 found;
    logic [SlotBits-1:0]  lowest;
    logic [SlotWidth-1:0] first;
    logic [SlotWidth-1:0] last;

    assign first = part_first_q[c];
    assign last  = part_last_q[c];

    always_comb begin
      found  = 1'b0;
      lowest = '0;
      for (int s = Tracks - 1; s >= 0; s--) begin
        if (free_q[s] && 32'(s) >= 32'(first) && 32'(s) <= 32'(last)) begin
          found  = 1'b1;
          lowest = SlotBits'(s);
        end
      end
    end

    a_search_current: assert property ($stable(first) && $stable(last)
                                       && !(start_taken_q && 32'(slot_q) >= 32'(first)
                                            && 32'(slot_q) <= 32'(last))
                                       |-> free_ok[c] == found
                                       && (!found || free_index[c] == lowest));
  end

  for (genvar c = 0; c < Clients; c++) begin : g_resume_check
    logic [SlotBits-1:0] resume_index;

    assign resume_index = resume_slot_q[c][SlotBits-1:0];

    a_resume_holds_none: assert property (resume_valid_q[c] |-> !holds_q[resume_index] && !free_q[resume_index]
                                          && (client_q != ClientBits'(c)
                                              || state_q inside {MatchIdle, MatchEnd}));
    a_resume_in_partition: assert property (start_i && start_client == ClientBits'(c) && resume_valid_q[c]
                                            |-> part_lower[c][resume_index]
                                            && resume_slot_q[c] <= part_last_q[c]);
    a_partition_settled: assert property (start_i && start_client == ClientBits'(c)
                                          |-> part_first_q[c] == first_i[c]
                                          && part_last_q[c] == last_i[c]);
  end

  // Holder entries of the step's client, with a write still on its way
  // applied. A detection held since the pass start names a slot that holds
  // it, and no slot is named twice.
  for (genvar c = 0; c < Clients; c++) begin : g_holder_check
    logic [HolderWidth-1:0] offered;
    logic                   held_named;
    logic                   held_distinct;
    logic [Tracks-1:0]      named;
    logic [SlotWidth-1:0]   entry_slot;

    assign offered = g_holder[c].u_holder.g_array.mem_q[offer_q.key.addr[DetAddrBits-1:0]];

    always_comb begin
      held_named    = 1'b1;
      held_distinct = 1'b1;
      named         = '0;
      entry_slot    = '0;
      if (state_q != MatchIdle && client_q == ClientBits'(c)) begin
        for (int d = 0; d < Detections; d++) begin
          if (held_bits_q[c][d]) begin
            // The slot is the top field of an entry
            entry_slot = g_holder[c].u_holder.g_array.mem_q[d][HolderWidth-1-:SlotWidth];
            if (wr_pending_q && wr_addr_q == DetAddrBits'(d)) begin
              entry_slot = wr_data_q.slot;
            end
            if (entry_slot > last_q || !lower_q[entry_slot[SlotBits-1:0]]) begin
              held_named = 1'b0;
            end else begin
              held_named    &= holds_q[entry_slot[SlotBits-1:0]];
              held_distinct &= !named[entry_slot[SlotBits-1:0]];
              named[entry_slot[SlotBits-1:0]] = 1'b1;
            end
          end
        end
      end
    end

    a_holder_read: assert property (state_q == MatchHoldWait && client_q == ClientBits'(c)
                                    |-> hold_rdata[c] == offered);
    a_holder_kept: assert property (state_q == MatchDecide && held_q && client_q == ClientBits'(c)
                                    |-> holder_q == ovf_holder_t'(offered));
    a_held_named: assert property (held_named);
    a_held_distinct: assert property (held_distinct);
  end
`endif

endmodule
