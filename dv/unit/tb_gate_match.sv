// Unit testbench of the gate matching against the greedy reference's pair sets.
module tb_gate_match;
  import ovf_pkg::*;
  import ovf_gate_pkg::*;

  localparam ovf_cfg_t Cfg = OvfDefaultCfg;
  localparam int unsigned MaxEntries = Cfg.Detections;
  localparam int unsigned StepCycles = 2_000;     // watchdog of one ASSOC step
  localparam int unsigned MaxSteps = 2_000;       // per set
  localparam int unsigned MaxBirths = 8;
  localparam int unsigned StartGap = 4;           // idle cycles after a step ends
  localparam int NoMatch = -1;

  logic                                clk;
  logic                                rst_n;

  logic           [   Cfg.Clients-1:0] client_clear;
  logic           [   Cfg.Clients-1:0] pass_start;
  logic           [ DetCountWidth-1:0] det_stored        [Cfg.Clients];
  logic           [    Cfg.Tracks-1:0] slot_valid;
  logic                                start;
  logic           [   ClientWidth-1:0] client;
  logic           [     SlotWidth-1:0] first_slot        [Cfg.Clients];
  logic           [     SlotWidth-1:0] last_slot         [Cfg.Clients];
  logic                                done;
  logic                                more;
  logic                                rescan;
  logic           [     SlotWidth-1:0] rescan_slot;
  logic [$clog2(MaxProposals + 1)-1:0] proposals;
  logic                                slot_reset;
  logic           [     SlotWidth-1:0] slot_reset_slot;
  logic                                list_ready;
  logic           [     SlotWidth-1:0] list_slot;
  logic                                list_filled;
  logic           [   Cfg.Clients-1:0] first_read;
  logic           [     SlotWidth-1:0] first_read_slot   [Cfg.Clients];
  logic           [ ListWordWidth-1:0] first_read_word   [Cfg.Clients];
  logic                                list_req;
  logic           [     SlotWidth-1:0] list_req_slot;
  logic           [ ListWordWidth-1:0] list_req_word;
  ovf_list_word_t                      list_data;
  logic                                pos_wr;
  logic           [     SlotWidth-1:0] pos_slot;
  logic           [  ListPosWidth-1:0] pos;
  logic           [    Cfg.Tracks-1:0] holds;
  logic                                birth;
  logic           [   ClientWidth-1:0] birth_client;
  logic           [      DetWidth-1:0] birth_det;
  logic           [   Cfg.Clients-1:0] birth_next_valid;
  logic           [      DetWidth-1:0] birth_next        [Cfg.Clients];
  logic           [ DetCountWidth-1:0] taken             [Cfg.Clients];

  ovf_gate_match #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .client_clear_i    (client_clear),
    .pass_start_i      (pass_start),
    .det_stored_i      (det_stored),
    .slot_valid_i      (slot_valid),
    .start_i           (start),
    .client_i          (client),
    .first_i           (first_slot),
    .last_i            (last_slot),
    .done_o            (done),
    .more_o            (more),
    .rescan_o          (rescan),
    .rescan_slot_o     (rescan_slot),
    .proposals_o       (proposals),
    .slot_reset_i      (slot_reset),
    .slot_reset_slot_i (slot_reset_slot),
    .list_ready_i      (list_ready),
    .list_slot_i       (list_slot),
    .list_filled_i     (list_filled),
    .first_req_o       (first_read),
    .first_slot_o      (first_read_slot),
    .first_word_o      (first_read_word),
    .list_req_o        (list_req),
    .list_slot_o       (list_req_slot),
    .list_word_o       (list_req_word),
    .list_data_i       (list_data),
    .pos_wr_o          (pos_wr),
    .pos_slot_o        (pos_slot),
    .pos_o             (pos),
    .holds_o           (holds),
    .birth_i           (birth),
    .birth_client_i    (birth_client),
    .birth_det_i       (birth_det),
    .birth_next_valid_o(birth_next_valid),
    .birth_next_o      (birth_next),
    .taken_o           (taken)
  );

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // LIST STORE
  // Registered macro data, so the word arrives two cycles after the request.
  // The first read of a step is issued with the accept.
  ovf_list_word_t list_store[Cfg.Tracks][ListWords];
  ovf_list_word_t read_stage;

  always_ff @(posedge clk) begin
    if (start && first_read[client]) begin
      read_stage <= list_store[first_read_slot[client]][first_read_word[client]];
    end else if (list_req) begin
      read_stage <= list_store[list_req_slot][list_req_word];
    end
    list_data <= read_stage;
  end

  a_one_read: assert property (@(posedge clk) disable iff (!rst_n) !(start && first_read[client] && list_req));

  // HELD POSITIONS
  int held_pos[Cfg.Tracks];

  always_ff @(posedge clk) begin
    if (pos_wr) held_pos[pos_slot] <= int'(pos);
  end

  // SET UNDER TEST
  int            set_tracks;
  int            set_dets;
  int            want_proposals;
  int            want_rescans;
  bit            flagged        [Cfg.Tracks];
  int            full_count     [Cfg.Tracks];
  int            full_det       [Cfg.Tracks]                  [MaxEntries];
  logic   [31:0] full_distance  [Cfg.Tracks]                  [MaxEntries];
  int            window_start   [Cfg.Tracks];
  int            expected       [Cfg.Tracks];

  int            errors = 0;
  int            other_gap = 1;                   // cycles from done to the other slot event
  int            sets = 0;
  int            total_proposals = 0;
  int            total_rescans = 0;

  task automatic record_error(string text);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR: %s", $time, text);
  endtask

  // STIMULUS HELPERS
  task automatic idle_inputs();
    client_clear    = '0;
    pass_start      = '0;
    start           = 1'b0;
    client          = '0;
    first_slot      = '{default: '0};
    last_slot       = '{default: '0};
    slot_reset      = 1'b0;
    slot_reset_slot = '0;
    list_ready      = 1'b0;
    list_slot       = '0;
    list_filled     = 1'b0;
    birth           = 1'b0;
    birth_client    = '0;
    birth_det       = '0;
  endtask

  // Writes the next LIST_SIZE entries of a slot's list into the store
  task automatic load_window(int slot, output bit filled);
    int count;
    ovf_entry_t entry;
    count = full_count[slot] - window_start[slot];
    if (count > ListSize) count = ListSize;
    if (count < 0) count = 0;
    for (int k = 0; k < ListSize; k++) begin
      entry = '0;
      if (k < count) begin
        entry.key.distance = full_distance[slot][window_start[slot]+k];
        entry.key.addr     = DetWidth'(full_det[slot][window_start[slot]+k]);
        entry.last         = (k == count - 1);
        entry.truncated    = (k == count - 1) && (window_start[slot] + count < full_count[slot]);
      end
      list_store[slot][k/WordEntries][k%WordEntries] = entry;
    end
    filled = (count > 0);
  endtask

  task automatic mark_list(int slot, bit filled);
    @(negedge clk);
    list_ready  = 1'b1;
    list_slot   = SlotWidth'(slot);
    list_filled = filled;
    @(negedge clk);
    list_ready  = 1'b0;
  endtask

  // VECTOR FILE
  function automatic bit read_set(int fd);
    string line;
    string word;
    string kind;
    int    number;
    int    first_value;
    int    second_value;
    int    slot;
    logic [31:0] distance;
    for (int s = 0; s < Cfg.Tracks; s++) begin
      flagged[s]      = 1'b0;
      full_count[s]   = 0;
      window_start[s] = 0;
      expected[s]     = NoMatch;
    end
    slot = 0;
    while ($fgets(line, fd) > 0) begin
      void'($sscanf(line, "%s", word));
      if (word == "done") return 1'b0;
      if (word == "end") return 1'b1;
      if (word == "set") begin
        void'($sscanf(line, "set %d %d %d %d %d %s", number, set_tracks, set_dets,
                      want_proposals, want_rescans, kind));
      end else if (word == "flag") begin
        void'($sscanf(line, "flag %d", first_value));
        flagged[first_value] = 1'b1;
      end else if (word == "list") begin
        void'($sscanf(line, "list %d %d", slot, second_value));
      end else if (word == "entry") begin
        void'($sscanf(line, "entry %d %h", first_value, distance));
        full_det[slot][full_count[slot]]      = first_value;
        full_distance[slot][full_count[slot]] = distance;
        full_count[slot]++;
      end else if (word == "expect") begin
        void'($sscanf(line, "expect %d %d", first_value, second_value));
        expected[first_value] = second_value;
      end
    end
    return 1'b0;
  endfunction

  // ONE SET
  task automatic run_set();
    bit filled;
    bit finished;
    int steps;
    int cycles;
    int step_proposals;
    int rescans;
    int got;
    int matched;
    int lowest;
    bit taken_det[MaxEntries];

    // Slot events of PREDICT, then the GATE pass
    det_stored[0] = DetCountWidth'(set_dets);
    last_slot[0]  = SlotWidth'(set_tracks - 1);
    slot_valid    = '0;
    for (int s = 0; s < set_tracks; s++) slot_valid[s] = 1'b1;
    for (int s = 0; s < Cfg.Tracks; s++) begin
      @(negedge clk);
      slot_reset      = 1'b1;
      slot_reset_slot = SlotWidth'(s);
    end
    @(negedge clk);
    slot_reset = 1'b0;
    pass_start = Cfg.Clients'(1);
    @(negedge clk);
    pass_start = '0;
    for (int s = 0; s < set_tracks; s++) begin
      if (flagged[s]) begin
        filled = 1'b0;
        full_count[s] = 0;
      end else begin
        load_window(s, filled);
      end
      mark_list(s, filled);
    end

    // ASSOC steps until no track is left free
    steps          = 0;
    step_proposals = 0;
    rescans        = 0;
    finished       = 1'b0;
    while (!finished) begin
      repeat (StartGap) @(negedge clk);
      start  = 1'b1;
      client = '0;
      @(negedge clk);
      start  = 1'b0;
      cycles = 0;
      while (!done && cycles < StepCycles) begin
        @(posedge clk);
        #1;
        cycles++;
      end
      if (!done) begin
        record_error($sformatf("set %0d: ASSOC step %0d without done", sets, steps));
        return;
      end
      if (proposals > MaxProposals) record_error($sformatf("set %0d: %0d proposals in a step", sets,
                                                    proposals));
      step_proposals += int'(proposals);
      steps++;

      // Another client's BIRTH step may start right after the ASSOC step
      if (set_tracks < Cfg.Tracks) begin
        repeat (other_gap) @(negedge clk);
        slot_reset      = 1'b1;
        slot_reset_slot = SlotWidth'(Cfg.Tracks - 1);
        @(negedge clk);
        slot_reset = 1'b0;
      end

      if (rescan) begin
        rescans++;
        window_start[rescan_slot] += ListSize;
        load_window(int'(rescan_slot), filled);
        repeat (StartGap) @(negedge clk);
        mark_list(int'(rescan_slot), filled);
      end else if (!more) begin
        finished = 1'b1;
      end
      if (steps >= MaxSteps) begin
        record_error($sformatf("set %0d: no end after %0d steps", sets, steps));
        return;
      end
    end
    repeat (3) @(posedge clk);
    #1;

    // Matching against the reference
    matched = 0;
    for (int d = 0; d < set_dets; d++) taken_det[d] = 1'b0;
    for (int s = 0; s < set_tracks; s++) begin
      got = NoMatch;
      if (holds[s]) begin
        got = full_det[s][window_start[s]+held_pos[s]];
        taken_det[got] = 1'b1;
        matched++;
      end
      if (got != expected[s])
        record_error($sformatf("set %0d: slot %0d holds detection %0d, reference %0d", sets, s, got,
                        expected[s]));
    end
    if (step_proposals != want_proposals)
      record_error($sformatf("set %0d: %0d proposals, reference %0d", sets, step_proposals,
                      want_proposals));
    if (rescans != want_rescans)
      record_error($sformatf("set %0d: %0d rescans, reference %0d", sets, rescans, want_rescans));
    if (int'(taken[0]) != matched)
      record_error($sformatf("set %0d: taken %0d, %0d matched", sets, taken[0], matched));

    // Births walk the unmatched detections in index order
    for (int b = 0; b < MaxBirths; b++) begin
      lowest = NoMatch;
      for (int d = set_dets - 1; d >= 0; d--) if (!taken_det[d]) lowest = d;
      if (lowest == NoMatch) begin
        if (birth_next_valid[0]) record_error($sformatf("set %0d: birth candidate %0d with none left",
                                                 sets, birth_next[0]));
        break;
      end
      if (!birth_next_valid[0] || int'(birth_next[0]) != lowest) begin
        record_error($sformatf("set %0d: birth candidate %0d (valid %0b), reference %0d", sets,
                        birth_next[0], birth_next_valid[0], lowest));
        break;
      end
      @(negedge clk);
      birth        = 1'b1;
      birth_client = '0;
      birth_det    = DetWidth'(lowest);
      @(negedge clk);
      birth = 1'b0;
      taken_det[lowest] = 1'b1;
      repeat (3) @(posedge clk);
      #1;
    end

    total_proposals += step_proposals;
    total_rescans   += rescans;
  endtask

  // MAIN
  initial begin
    string path;
    int    fd;
    idle_inputs();
    for (int c = 0; c < Cfg.Clients; c++) det_stored[c] = '0;
    slot_valid = '0;
    if (!$value$plusargs("VECTORS=%s", path)) path = "gate_match.vec";
    void'($value$plusargs("OTHER_GAP=%d", other_gap));
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $fatal(1);
    end

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    client_clear = '1;
    @(negedge clk);
    client_clear = '0;

    while (read_set(fd)) begin
      run_set();
      sets++;
    end
    $fclose(fd);

    $display("gate match: %0d sets, %0d proposals, %0d rescans", sets, total_proposals,
             total_rescans);
    if (sets == 0) record_error("no set in the vector file");
    if (errors == 0) $display("TEST PASSED tb_gate_match");
    else $display("TEST FAILED tb_gate_match: %0d errors", errors);
    $finish;
  end

endmodule
