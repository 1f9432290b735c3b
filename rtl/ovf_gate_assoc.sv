// Per-client association store of the gate unit: best pairs, detection flags and block bounds.
module ovf_gate_assoc
  import ovf_pkg::*;
  import ovf_gate_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                                               clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                               rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic [                             Cfg.Clients-1:0] client_clear_i,
  input  logic [                             Cfg.Clients-1:0] assoc_start_i,
  input  logic [                             ClientWidth-1:0] client_i,
  input  logic [                               SlotWidth-1:0] slot_i,
  input  logic [                              RoundWidth-1:0] round_i,
  input  logic                                               rd_en_i,
  input  logic [                  $clog2(Cfg.Detections)-1:0] rd_addr_i,
  input  logic                                               wr_en_i,
  input  logic [                  $clog2(Cfg.Detections)-1:0] wr_addr_i,
  input  ovf_best_t                                          wr_data_i,
  output ovf_best_t                                          best_o,
  input  logic [                  $clog2(Cfg.Detections)-1:0] ret_addr_i,
  output logic                                               ret_matched_o,
  output logic                                               ret_fresh_o,
  input  logic [                  $clog2(Cfg.Detections)-1:0] check_addr_i,
  output logic                                               check_matched_o,
  output logic                                               check_fresh_o,
  input  logic [                  $clog2(Cfg.Detections)-1:0] near_addr_i,
  input  f32_t                                               near_dist_i,
  output logic                                               near_fresh_o,
  output logic                                               near_barred_o,
  input  logic                                               pick_i,
  input  logic                                               bound_wr_i,
  input  logic [$clog2(Cfg.Detections / FenceStride)-1:0] block_i,
  input  f32_t                                               bound_dist_i,
  input  logic [                           DetCountWidth-1:0] det_stored_i   [Cfg.Clients],
  input  logic [                                DetWidth-1:0] birth_cursor_i [Cfg.Clients],
  output logic [                             Cfg.Clients-1:0] birth_next_valid_o,
  output logic [                                DetWidth-1:0] birth_next_o   [Cfg.Clients]
);

  localparam int unsigned Clients     = Cfg.Clients;
  localparam int unsigned Detections  = Cfg.Detections;
  localparam int unsigned DetAddrBits = $clog2(Detections);
  localparam int unsigned ClientBits  = (Clients > 1) ? $clog2(Clients) : 1;
  localparam int unsigned BestWidth   = $bits(ovf_best_t);
  localparam int unsigned Blocks      = Detections / FenceStride;
  localparam int unsigned BlockShift  = $clog2(FenceStride);
  localparam int unsigned BlockBits   = $clog2(Blocks);

  logic [ClientBits-1:0] client;

  assign client = client_i[ClientBits-1:0];

  // Only the client index bits in use are read
  if (ClientBits < ClientWidth) begin : g_upper_client
    logic [ClientWidth-ClientBits-1:0] unused_client;

    assign unused_client = client_i[ClientWidth-1:ClientBits];
  end

  // BEST PAIRS
  logic [BestWidth-1:0] best_rdata [Clients];

  for (genvar c = 0; c < Clients; c++) begin : g_best
    logic                   ram_req;
    logic [DetAddrBits-1:0] ram_addr;

    assign ram_req  = (client == ClientBits'(c)) && (rd_en_i || wr_en_i);
    assign ram_addr = wr_en_i ? wr_addr_i : rd_addr_i;

    ovf_sram_1p #(
      .Depth (Detections),
      .Width (BestWidth)
    ) u_best (
      .clk_i   (clk_i),
      .req_i   (ram_req),
      .we_i    (wr_en_i),
      .addr_i  (ram_addr),
      .wdata_i (wr_data_i),
      .wmask_i ('1),
      .rdata_o (best_rdata[c])
    );
  end

  assign best_o = ovf_best_t'(best_rdata[client]);

  // DETECTION FLAGS
  logic [Detections-1:0] matched_q [Clients];
  logic [Detections-1:0] fresh_q   [Clients];

  assign ret_matched_o   = matched_q[client][ret_addr_i];
  assign ret_fresh_o     = fresh_q[client][ret_addr_i];
  assign check_matched_o = matched_q[client][check_addr_i];
  assign check_fresh_o   = fresh_q[client][check_addr_i];
  assign near_fresh_o    = fresh_q[client][near_addr_i];

  for (genvar c = 0; c < Clients; c++) begin : g_flags
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        matched_q[c] <= '0;
        fresh_q[c]   <= '0;
      end else if (assoc_start_i[c] || client_clear_i[c]) begin
        matched_q[c] <= '0;
        fresh_q[c]   <= '0;
      end else if (client == ClientBits'(c)) begin
        if (wr_en_i) begin
          fresh_q[c][wr_addr_i] <= 1'b1;
        end
        if (pick_i) begin
          matched_q[c][near_addr_i] <= 1'b1;
        end
      end
    end
  end

  // BLOCK BOUNDS
  // A list that overflowed leaves the pairs past its last entry unreported.
  // They are no smaller than that entry, so the list step records the last
  // distance and its slot on every 32-entry block its window touches, and a
  // PICK whose pair is larger than the bound of its detection's block waits
  // for a later round. The smallest remaining pair is never barred, so every
  // round still matches at least one pair.
  ovf_best_t            bound_q       [Clients][Blocks];
  logic [Blocks-1:0]    bound_valid_q [Clients];
  ovf_best_t            bound_key;
  ovf_best_t            bound_old;
  logic                 bound_improves;
  ovf_best_t            pick_bound;
  logic [BlockBits-1:0] pick_block;

  assign bound_key = '{distance: bound_dist_i, slot: slot_i, round: round_i};
  assign bound_old = bound_q[client][block_i];
  assign bound_improves = !(bound_valid_q[client][block_i] && bound_old.round == round_i)
                        || f32_lt(bound_key.distance, bound_old.distance)
                        || (!f32_lt(bound_old.distance, bound_key.distance)
                            && bound_key.slot < bound_old.slot);

  assign pick_block    = near_addr_i[DetAddrBits-1:BlockShift];
  assign pick_bound    = bound_q[client][pick_block];
  assign near_barred_o = bound_valid_q[client][pick_block] && (pick_bound.round == round_i)
                       && (f32_lt(pick_bound.distance, near_dist_i)
                           || (!f32_lt(near_dist_i, pick_bound.distance)
                               && pick_bound.slot < slot_i));

  for (genvar c = 0; c < Clients; c++) begin : g_bound
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bound_q[c]       <= '{default: '0};
        bound_valid_q[c] <= '0;
      end else if (assoc_start_i[c] || client_clear_i[c]) begin
        bound_valid_q[c] <= '0;
      end else if (bound_wr_i && client == ClientBits'(c) && bound_improves) begin
        bound_q[c][block_i]       <= bound_key;
        bound_valid_q[c][block_i] <= 1'b1;
      end
    end
  end

  // BIRTH CANDIDATES
  for (genvar c = 0; c < Clients; c++) begin : g_birth
    ovf_gate_birth #(
      .Cfg (Cfg)
    ) u_birth (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .matched_i (matched_q[c]),
      .stored_i  (det_stored_i[c]),
      .cursor_i  (birth_cursor_i[c]),
      .valid_o   (birth_next_valid_o[c]),
      .next_o    (birth_next_o[c])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_one_port_use: assert property (!(wr_en_i && rd_en_i));
  a_pick_unmatched: assert property (pick_i |-> !matched_q[client][near_addr_i]);
  a_client_in_range: assert property (rd_en_i || wr_en_i || pick_i || bound_wr_i
                                      |-> 32'(client_i) < Clients);
`endif

endmodule
