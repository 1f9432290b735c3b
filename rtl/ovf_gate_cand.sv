// Candidate list of the track being scanned, kept sorted by key.
module ovf_gate_cand
  import ovf_pkg::*;
  import ovf_gate_pkg::*;
(
  input  logic                       clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                       rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                       clear_i,
  input  logic                       restore_i,
  input  logic [ListCountWidth-1:0]  restore_count_i,
  input  logic                       restore_truncated_i,
  input  logic                       load_i,
  input  logic [ ListWordWidth-1:0]  load_index_i,
  // Flags of loaded entries are rebuilt from the count
  /* verilator lint_off UNUSEDSIGNAL */
  input  ovf_list_word_t             load_word_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                       insert_i,
  input  ovf_key_t                   key_i,
  input  logic [ ListWordWidth-1:0]  word_index_i,
  output ovf_list_word_t             word_o,
  output logic [ListCountWidth-1:0]  count_o,
  output logic                       truncated_o
);

  ovf_key_t [ListSize-1:0]   entry_q;
  ovf_key_t [ListWords-1:0][WordEntries-1:0] entry_words;   // the same entries by word
  logic [ListCountWidth-1:0] count_q;
  logic                      truncated_q;

  // SORTED INSERT
  // Entries below the count that do not exceed the key form a thermometer
  // code, so each entry takes its own value, the key or its lower neighbour.
  logic [ListSize-1:0] stays;
  logic                full;

  assign full        = count_q == ListCountWidth'(ListSize);
  assign entry_words = entry_q;

  for (genvar e = 0; e < ListSize; e++) begin : g_stays
    assign stays[e] = (ListCountWidth'(e) < count_q) && !key_lt(key_i, entry_q[e]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q     <= '0;
      count_q     <= '0;
      truncated_q <= 1'b0;
    end else if (clear_i) begin
      count_q     <= '0;
      truncated_q <= 1'b0;
    end else if (restore_i) begin
      count_q     <= restore_count_i;
      truncated_q <= restore_truncated_i;
    end else if (load_i) begin
      for (int e = 0; e < ListSize; e++) begin
        if (ListWordWidth'(e / WordEntries) == load_index_i) begin
          entry_q[e] <= load_word_i[e % WordEntries].key;
        end
      end
    end else if (insert_i) begin
      if (full) begin
        truncated_q <= 1'b1;
      end else begin
        count_q <= count_q + 1'b1;
      end
      for (int e = 0; e < ListSize; e++) begin
        if (!stays[e]) begin
          entry_q[e] <= (e == 0 || stays[e-1]) ? key_i : entry_q[e-1];
        end
      end
    end
  end

  // WORD READ-OUT
  for (genvar w = 0; w < WordEntries; w++) begin : g_word
    logic [ListCountWidth-1:0] index;

    assign index = ListCountWidth'(WordEntries * word_index_i + w);
    assign word_o[w] = '{
      key:       entry_words[word_index_i][w],
      last:      index + 1'b1 == count_q,
      truncated: truncated_q && (index + 1'b1 == count_q)
    };
  end

  assign count_o     = count_q;
  assign truncated_o = truncated_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_count_bound: assert property (32'(count_q) <= ListSize);
  a_truncated_full: assert property (truncated_q |-> full);
  a_one_operation: assert property ($onehot0({clear_i, restore_i, load_i, insert_i}));

  for (genvar e = 1; e < ListSize; e++) begin : g_sorted
    a_list_sorted: assert property (ListCountWidth'(e) < count_q |-> key_lt(entry_q[e-1], entry_q[e]));
  end
`endif

endmodule
