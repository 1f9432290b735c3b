// Client arbitration, pick register, check slot and address register of one AXI direction.
module ovf_axi_issue
  import ovf_pkg::*, ovf_bus_pkg::*;
#(
  parameter int unsigned Clients    = 4,
  parameter int unsigned IndexWidth = (Clients > 1) ? $clog2(Clients) : 1,
  parameter int unsigned OffsetBits = $clog2(AxiBoundaryBytes / AxiBeatBytes)
) (
  input  logic                   clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                   rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic [    Clients-1:0] req_valid_i,
  input  logic [  AddrWidth-1:0] req_addr_i       [Clients],
  input  logic [ OffsetBits-1:0] req_end_i        [Clients],  // beat of the last byte in its page
  input  logic [            4:0] req_beats_i      [Clients],
  input  logic [    Clients-1:0] req_last_i,                  // the part ends its request
  output logic [    Clients-1:0] req_take_o,
  output logic [    Clients-1:0] req_ready_o,                 // taken parts that end their request
  input  logic                   room_i,                      // the queues can take the slot
  output logic                   chk_valid_o,
  output logic [ClientWidth-1:0] chk_client_o,
  output logic [  AddrWidth-1:0] chk_addr_o,
  output logic [  AddrWidth-1:0] chk_last_o,
  output logic                   chk_load_o,
  output logic                   chk_next_valid_o,
  output logic [ClientWidth-1:0] chk_next_client_o,
  output logic [  AddrWidth-1:0] chk_next_addr_o,
  output logic [  AddrWidth-1:0] chk_next_last_o,
  input  logic                   chk_ok_i,
  output logic                   slot_done_o,                 // issued or refused
  output logic [ IndexWidth-1:0] slot_client_o,
  output logic [            4:0] slot_beats_o,
  output logic                   ax_valid_o,
  output logic [ClientWidth-1:0] ax_client_o,
  output logic [  AddrWidth-1:0] ax_addr_o,
  output logic [            7:0] ax_len_o,
  input  logic                   ax_ready_i,
  input  logic [    Clients-1:0] burst_done_i,                // last response of a burst
  input  logic [    Clients-1:0] answered_i,                  // refused burst answered
  output logic [    Clients-1:0] outstanding_o
);

  localparam int unsigned CountWidth = $clog2(AxiMaxOutstanding + 1);
  localparam int unsigned PageBits = $clog2(AxiBoundaryBytes);
  localparam int unsigned BeatBits = $clog2(AxiBeatBytes);

  typedef logic [IndexWidth-1:0] index_t;

  // ARBITRATION INTO THE PICK
  logic   [   Clients-1:0] eligible;
  logic                    pick_valid_q;
  index_t                  pick_client_q;
  logic   [ AddrWidth-1:0] pick_addr_q;
  logic   [ AddrWidth-1:0] pick_last_q;
  logic   [           4:0] pick_beats_q;
  logic                    pick_req_last_q;
  logic   [   Clients-1:0] pick_here;
  logic                    pick_free;
  logic                    slot_valid_q;
  index_t                  slot_client_q;
  logic   [ AddrWidth-1:0] slot_addr_q;
  logic   [ AddrWidth-1:0] slot_last_q;
  logic   [           4:0] slot_beats_q;
  logic                    slot_room;
  logic                    slot_advance;
  logic                    slot_issue;
  logic                    slot_refuse;
  logic                    slot_free;
  logic                    arb_valid;
  index_t                  arb_index;
  logic   [   Clients-1:0] unused_arb_grant;
  logic                    take;
  logic   [ AddrWidth-1:0] next_last;
  logic   [CountWidth-1:0] count_q                                           [Clients];
  logic   [   Clients-1:0] blocked_q;  // a refused burst is not yet answered
  logic                    ax_valid_q;

  // A client in the pick or the slot waits, so a refused burst is queued
  // before any later burst of that client reaches the bus.
  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      eligible[c] = req_valid_i[c]
                 && (count_q[c] < CountWidth'(AxiMaxOutstanding))
                 && !blocked_q[c]
                 && !(pick_valid_q && pick_client_q == index_t'(c))
                 && !(slot_valid_q && slot_client_q == index_t'(c));
    end
  end

  ovf_rr_arb #(
    .Count     (Clients),
    .IndexWidth(IndexWidth)
  ) u_arb (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (eligible),
    .accept_i(pick_free && arb_valid),
    .valid_o (arb_valid),
    .index_o (arb_index),
    .grant_o (unused_arb_grant)
  );

  // A burst never leaves the page of its first byte
  assign next_last = {
    req_addr_i[arb_index][AddrWidth-1:PageBits], req_end_i[arb_index], {BeatBits{1'b1}}
  };

  // The arbiter's choice and the split address are registered, and the
  // request is taken from the pick a cycle later at the earliest. A request
  // that is not taken is held by its client, so the pick stays current
  // while the client requests. A pick whose request was withdrawn is
  // dropped and replaced.
  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      pick_here[c]  = pick_valid_q && pick_client_q == index_t'(c);
      req_take_o[c] = pick_here[c] && req_valid_i[c] && !slot_valid_q;
    end
  end

  assign take        = |req_take_o;
  assign pick_free   = !slot_valid_q || !(|(pick_here & req_valid_i));
  assign req_ready_o = pick_req_last_q ? req_take_o : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q    <= 1'b0;
      pick_client_q   <= '0;
      pick_addr_q     <= '0;
      pick_last_q     <= '0;
      pick_beats_q    <= '0;
      pick_req_last_q <= 1'b0;
    end else if (pick_free) begin
      pick_valid_q <= arb_valid;
      if (arb_valid) begin
        pick_client_q   <= arb_index;
        pick_addr_q     <= req_addr_i[arb_index];
        pick_last_q     <= next_last;
        pick_beats_q    <= req_beats_i[arb_index];
        pick_req_last_q <= req_last_i[arb_index];
      end
    end
  end

  // CHECK SLOT
  // The slot moves on whenever the address register and the queues have
  // room, also for a refused burst, so the guard result stays off the path
  // to the request ready. It takes the next burst only once it is empty,
  // which keeps the AR or AW ready off the request readies and the next
  // slot valid. Bursts then leave the slot at most every second cycle.
  assign slot_room = (!ax_valid_q || ax_ready_i) && room_i;
  assign slot_advance = slot_valid_q && slot_room;
  assign slot_issue = slot_advance && chk_ok_i;
  assign slot_refuse = slot_advance && !chk_ok_i;

  // Formed from slot_room and not from slot_advance, which synthesis would
  // otherwise take from the buffer behind the slot_done_o port
  assign slot_free = !slot_valid_q || slot_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= 1'b0;
      slot_client_q <= '0;
      slot_addr_q   <= '0;
      slot_last_q   <= '0;
      slot_beats_q  <= '0;
    end else if (!slot_valid_q) begin
      slot_valid_q  <= take;
      slot_client_q <= pick_client_q;
      slot_addr_q   <= pick_addr_q;
      slot_last_q   <= pick_last_q;
      slot_beats_q  <= pick_beats_q;
    end else if (slot_advance) begin
      slot_valid_q <= 1'b0;
    end
  end

  assign chk_valid_o       = slot_valid_q;
  assign chk_client_o      = ClientWidth'(slot_client_q);
  assign chk_addr_o        = slot_addr_q;
  assign chk_last_o        = slot_last_q;

  assign slot_done_o       = slot_advance;
  assign slot_client_o     = slot_client_q;
  assign slot_beats_o      = slot_beats_q;

  // The guard keeps its own copy of the slot, loaded from these, so that
  // its answer leaves from flops and not from our slot outputs. The next
  // contents are the pick's flops. The load sees the AR or AW ready and the
  // valid sees the request valids, each through a few gates.
  assign chk_load_o        = slot_free;
  assign chk_next_valid_o  = take;
  assign chk_next_client_o = ClientWidth'(pick_client_q);
  assign chk_next_addr_o   = pick_addr_q;
  assign chk_next_last_o   = pick_last_q;

  // ADDRESS REGISTER
  index_t                 ax_client_q;
  logic   [AddrWidth-1:0] ax_addr_q;
  logic   [          7:0] ax_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ax_valid_q  <= 1'b0;
      ax_client_q <= '0;
      ax_addr_q   <= '0;
      ax_len_q    <= '0;
    end else if (!ax_valid_q || ax_ready_i) begin
      ax_valid_q <= slot_issue;
      if (slot_issue) begin
        ax_client_q <= slot_client_q;
        ax_addr_q   <= slot_addr_q;
        ax_len_q    <= 8'(slot_beats_q - 1'b1);
      end
    end
  end

  assign ax_valid_o  = ax_valid_q;
  assign ax_client_o = ClientWidth'(ax_client_q);
  assign ax_addr_o   = ax_addr_q;
  assign ax_len_o    = ax_len_q;

  // OUTSTANDING BURSTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < Clients; c++) begin
        count_q[c] <= '0;
      end
      blocked_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Clients; c++) begin
        if (req_take_o[c] && !burst_done_i[c]) begin
          count_q[c] <= count_q[c] + 1'b1;
        end else if (!req_take_o[c] && burst_done_i[c]) begin
          count_q[c] <= count_q[c] - 1'b1;
        end
        if (slot_refuse && slot_client_q == index_t'(c)) begin
          blocked_q[c] <= 1'b1;
        end else if (answered_i[c]) begin
          blocked_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      outstanding_o[c] = (count_q[c] != '0);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar c = 0; c < Clients; c++) begin : g_client_check
    a_count_bound :
    assert property (count_q[c] <= CountWidth'(AxiMaxOutstanding));
    a_done_counted :
    assert property (burst_done_i[c] |-> count_q[c] != '0);
    a_answer_blocked :
    assert property (answered_i[c] |-> blocked_q[c]);
  end

  a_ax_held :
  assert property (ax_valid_o && !ax_ready_i |=> ax_valid_o && $stable(
    {ax_client_o, ax_addr_o, ax_len_o}
  ));
  a_ax_len :
  assert property (ax_valid_o |-> ax_len_o < 8'(AxiMaxBurstBeats));
  a_issue_checked :
  assert property (slot_issue |-> chk_valid_o && chk_ok_i);
`endif

endmodule
