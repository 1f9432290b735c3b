// Client arbitration, partition check slot and address register of one AXI direction.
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
  output logic [    Clients-1:0] req_take_o,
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

  // ARBITRATION INTO THE CHECK SLOT
  logic   [   Clients-1:0] eligible;
  logic                    slot_valid_q;
  index_t                  slot_client_q;
  logic   [ AddrWidth-1:0] slot_addr_q;
  logic   [ AddrWidth-1:0] slot_last_q;
  logic   [           4:0] slot_beats_q;
  logic                    slot_advance;
  logic                    slot_issue;
  logic                    slot_refuse;
  logic                    slot_free;
  logic                    arb_valid;
  index_t                  arb_index;
  logic   [   Clients-1:0] arb_grant;
  logic                    take;
  logic   [ AddrWidth-1:0] next_last;
  logic   [CountWidth-1:0] count_q                                           [Clients];
  logic   [   Clients-1:0] blocked_q;  // a refused burst is not yet answered
  logic                    ax_valid_q;

  // A client in the slot waits, so a refused burst is queued before any
  // later burst of that client reaches the bus.
  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      eligible[c] = req_valid_i[c]
                 && (count_q[c] < CountWidth'(AxiMaxOutstanding))
                 && !blocked_q[c]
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
    .accept_i(take),
    .valid_o (arb_valid),
    .index_o (arb_index),
    .grant_o (arb_grant)
  );

  // The slot moves on whenever the address register and the queues have
  // room, also for a refused burst, so the guard result stays off the path
  // to the request ready.
  assign slot_advance = slot_valid_q && (!ax_valid_q || ax_ready_i) && room_i;
  assign slot_issue = slot_advance && chk_ok_i;
  assign slot_refuse = slot_advance && !chk_ok_i;
  assign slot_free = !slot_valid_q || slot_advance;
  assign take = arb_valid && slot_free;

  assign req_take_o = take ? arb_grant : '0;

  // A burst never leaves the page of its first byte
  assign next_last = {
    req_addr_i[arb_index][AddrWidth-1:PageBits], req_end_i[arb_index], {BeatBits{1'b1}}
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= 1'b0;
      slot_client_q <= '0;
      slot_addr_q   <= '0;
      slot_last_q   <= '0;
      slot_beats_q  <= '0;
    end else if (slot_free) begin
      slot_valid_q <= take;
      if (take) begin
        slot_client_q <= arb_index;
        slot_addr_q   <= req_addr_i[arb_index];
        slot_last_q   <= next_last;
        slot_beats_q  <= req_beats_i[arb_index];
      end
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
  // its answer leaves from flops and not from our slot outputs.
  assign chk_load_o        = slot_free;
  assign chk_next_valid_o  = take;
  assign chk_next_client_o = ClientWidth'(arb_index);
  assign chk_next_addr_o   = req_addr_i[arb_index];
  assign chk_next_last_o   = next_last;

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
