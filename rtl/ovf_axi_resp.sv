// Response register of one AXI direction, fed by the bus and by local error answers.
module ovf_axi_resp
  import ovf_pkg::*, ovf_bus_pkg::*;
#(
  parameter int unsigned Clients    = 4,
  parameter int unsigned IndexWidth = (Clients > 1) ? $clog2(Clients) : 1,
  parameter type         T          = logic,
  parameter bit          Bursts     = 1'b0                                  // answer every beat
) (
  input  logic                   clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                   rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic [    Clients-1:0] local_ready_i,            // refused burst at the head
  input  logic [            4:0] local_beats_i [Clients],
  input  T                       local_data_i,
  output logic [ IndexWidth-1:0] local_client_o,
  output logic                   local_end_o,
  input  logic                   bus_valid_i,
  input  logic [ClientWidth-1:0] bus_client_i,
  input  logic                   bus_end_i,
  input  T                       bus_data_i,
  output logic [ IndexWidth-1:0] bus_client_o,
  output logic [    Clients-1:0] burst_done_o,
  output logic [    Clients-1:0] answered_o,
  output logic [    Clients-1:0] valid_o,
  output T                       data_o
);

  typedef logic [IndexWidth-1:0] index_t;

  // Out-of-range indices never occur, so the client index is only narrowed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t narrow(logic [ClientWidth-1:0] client);
    return index_t'(client);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // LOCAL ANSWERS
  // Bus responses take priority because the ready stays high. Local error
  // answers fill the cycles without a bus response.
  logic   local_valid;
  index_t local_index;
  logic   local_take;
  logic   local_end;
  index_t bus_index;

  ovf_prio_enc #(
    .Width     (Clients),
    .IndexWidth(IndexWidth)
  ) u_local_pick (
    .bits_i (local_ready_i),
    .mask_i ({Clients{1'b1}}),
    .valid_o(local_valid),
    .index_o(local_index)
  );

  assign bus_index  = narrow(bus_client_i);
  assign local_take = local_valid && !bus_valid_i;

  if (Bursts) begin : g_burst
    logic [4:0] count_q[Clients];

    assign local_end = local_take && (count_q[local_index] == local_beats_i[local_index] - 1'b1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned c = 0; c < Clients; c++) begin
          count_q[c] <= '0;
        end
      end else if (local_take) begin
        count_q[local_index] <= local_end ? '0 : count_q[local_index] + 1'b1;
      end
    end
  end else begin : g_single
    logic [4:0] unused_beats[Clients];

    assign unused_beats = local_beats_i;
    assign local_end    = local_take;
  end

  always_comb begin
    burst_done_o = '0;
    answered_o   = '0;
    if (bus_valid_i) begin
      burst_done_o[bus_index] = bus_end_i;
    end else if (local_end) begin
      burst_done_o[local_index] = 1'b1;
      answered_o[local_index]   = 1'b1;
    end
  end

  assign local_client_o = local_index;
  assign local_end_o    = local_end;
  assign bus_client_o   = bus_index;

  // RESPONSE REGISTER
  logic   valid_q;
  index_t client_q;
  T       data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      client_q <= '0;
      data_q   <= '0;
    end else begin
      valid_q <= bus_valid_i || local_take;
      if (bus_valid_i) begin
        client_q <= bus_index;
        data_q   <= bus_data_i;
      end else if (local_take) begin
        client_q <= local_index;
        data_q   <= local_data_i;
      end
    end
  end

  always_comb begin
    valid_o = '0;
    valid_o[client_q] = valid_q;
  end

  assign data_o = data_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_bus_client_built :
  assert property (bus_valid_i |-> 32'(bus_client_i) < Clients);
  a_done_onehot :
  assert property ($onehot0(burst_done_o));

  if (Bursts) begin : g_burst_check
    a_local_beats :
    assert property (local_valid |-> local_beats_i[local_index] != '0);
  end
`endif

endmodule
