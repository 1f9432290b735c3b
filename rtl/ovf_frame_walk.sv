// Next marked slot of a client's partition at or after a cursor.
module ovf_frame_walk
  import ovf_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic [ SlotWidth-1:0] first_i,
  input  logic [ SlotWidth-1:0] last_i,
  input  logic                  start_i,
  input  logic [   SlotWidth:0] cursor_i,
  input  logic [Cfg.Tracks-1:0] bits_i,
  output logic                  valid_o,
  output logic                  found_o,
  output logic [ SlotWidth-1:0] slot_o
);

  localparam int unsigned Tracks = Cfg.Tracks;
  localparam int unsigned IndexWidth = $clog2(Tracks);

  typedef logic [Tracks-1:0] mask_t;

  // Partition end, registered because the partition only changes while the
  // client is idle
  mask_t upper_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_q <= '0;
    end else begin
      upper_q <= {Tracks{1'b1}} >> (Tracks - 1 - int'(last_i));
    end
  end

  // STAGE 1: masked vector
  logic  [SlotWidth:0] lower;
  mask_t               lower_mask;
  mask_t               search_q;
  logic                search_valid_q;

  assign lower      = (cursor_i > (SlotWidth + 1)'(first_i)) ? cursor_i : (SlotWidth + 1)'(first_i);
  assign lower_mask = (lower >= (SlotWidth + 1)'(Tracks)) ? '0 : ({Tracks{1'b1}} << lower);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_q       <= '0;
      search_valid_q <= 1'b0;
    end else begin
      search_valid_q <= start_i;
      if (start_i) begin
        search_q <= bits_i & lower_mask;
      end
    end
  end

  // STAGE 2: lowest set bit
  logic                  enc_valid;
  logic [IndexWidth-1:0] enc_index;

  ovf_prio_enc #(
    .Width(Tracks)
  ) u_enc (
    .bits_i (search_q),
    .mask_i (upper_q),
    .valid_o(enc_valid),
    .index_o(enc_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      found_o <= 1'b0;
      slot_o  <= '0;
    end else begin
      valid_o <= search_valid_q && !start_i;
      if (search_valid_q) begin
        found_o <= enc_valid;
        slot_o  <= SlotWidth'(enc_index);
      end
    end
  end

endmodule
