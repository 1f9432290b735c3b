// Cuts segments into bursts of at most 16 beats that stay inside one 4 KB page.
module ovf_rdp_axi_split
  import ovf_rdp_pkg::*, ovf_bus_pkg::*;
#(
  parameter int unsigned BurstWidth = $clog2(AxiMaxBurstBeats + 1)
) (
  input  logic                          clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                          rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                          clear_i,
  input  logic                          drop_i,         // take segments and discard them
  input  logic                          seg_valid_i,
  input  rdp_segment_t                  seg_i,
  output logic                          seg_ready_o,
  output logic                          burst_valid_o,
  output logic         [ AddrWidth-1:0] burst_addr_o,
  output logic         [ AddrWidth-1:0] burst_last_o,   // last byte of the burst
  output logic         [BurstWidth-1:0] burst_beats_o,
  output logic         [           1:0] burst_kind_o,
  input  logic                          burst_ready_i,
  output logic                          busy_o
);

  localparam int unsigned PageBits = $clog2(AxiBoundaryBytes);
  localparam int unsigned BeatBits = $clog2(AxiBeatBytes);
  localparam int unsigned OffsetBits = PageBits - BeatBits;  // beat index in a page
  localparam int unsigned PageBeats = AxiBoundaryBytes / AxiBeatBytes;

  typedef logic [OffsetBits-1:0] offset_t;

  // SEGMENT STATE
  logic                             active_q;
  logic    [         AddrWidth-1:0] addr_q;
  logic    [      SegBeatWidth-1:0] left_q;
  logic    [                   1:0] kind_q;

  // NEXT BURST
  offset_t                          offset;
  logic    [          OffsetBits:0] room;  // beats up to the page end
  logic    [        BurstWidth-1:0] capped;
  logic    [        BurstWidth-1:0] beats;
  logic                             seg_end;
  offset_t                          end_offset;
  logic    [         AddrWidth-1:0] next_last;
  logic    [         AddrWidth-1:0] next_addr;
  logic    [AddrWidth-PageBits-1:0] page;
  logic    [AddrWidth-PageBits-1:0] next_page;
  logic    [          OffsetBits:0] next_offset;

  assign offset = addr_q[PageBits-1:BeatBits];
  assign room = (OffsetBits + 1)'(PageBeats) - (OffsetBits + 1)'(offset);
  assign capped = (left_q < SegBeatWidth'(AxiMaxBurstBeats))
                ? BurstWidth'(left_q) : BurstWidth'(AxiMaxBurstBeats);
  assign beats = (room < (OffsetBits + 1)'(capped)) ? BurstWidth'(room) : capped;
  assign seg_end = (left_q == SegBeatWidth'(beats));
  assign end_offset = offset + offset_t'(beats) - 1'b1;
  assign next_last = {addr_q[AddrWidth-1:PageBits], end_offset, {BeatBits{1'b1}}};

  // The page increment runs beside the burst length, off the address flops
  assign page = addr_q[AddrWidth-1:PageBits];
  assign next_page = page + 1'b1;
  assign next_offset = (OffsetBits + 1)'(offset) + (OffsetBits + 1)'(beats);
  assign next_addr = {
    next_offset[OffsetBits] ? next_page : page, next_offset[OffsetBits-1:0], {BeatBits{1'b0}}
  };

  // HANDSHAKES
  logic out_valid_q;
  logic out_free;
  logic step;
  logic take;

  assign out_free = !out_valid_q || burst_ready_i;
  assign step = active_q && out_free;
  // Nothing is taken in a clear cycle, so no segment is lost to it
  assign seg_ready_o = !clear_i && (drop_i || !active_q || (step && seg_end));
  assign take = seg_valid_i && seg_ready_o && !drop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      addr_q   <= '0;
      left_q   <= '0;
      kind_q   <= '0;
    end else if (clear_i || drop_i) begin
      active_q <= 1'b0;
    end else if (take) begin
      active_q <= 1'b1;
      addr_q   <= seg_i.addr;
      left_q   <= seg_i.beats;
      kind_q   <= seg_i.kind;
    end else if (step) begin
      active_q <= !seg_end;
      addr_q   <= next_addr;
      left_q   <= left_q - SegBeatWidth'(beats);
    end
  end

  // BURST REGISTER
  logic [ AddrWidth-1:0] out_addr_q;
  logic [ AddrWidth-1:0] out_last_q;
  logic [BurstWidth-1:0] out_beats_q;
  logic [           1:0] out_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_addr_q  <= '0;
      out_last_q  <= '0;
      out_beats_q <= '0;
      out_kind_q  <= '0;
    end else if (clear_i || drop_i) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= step;
      if (step) begin
        out_addr_q  <= addr_q;
        out_last_q  <= next_last;
        out_beats_q <= beats;
        out_kind_q  <= kind_q;
      end
    end
  end

  assign burst_valid_o = out_valid_q;
  assign burst_addr_o  = out_addr_q;
  assign burst_last_o  = out_last_q;
  assign burst_beats_o = out_beats_q;
  assign burst_kind_o  = out_kind_q;
  assign busy_o        = active_q || out_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_seg_beats :
  assert property (seg_valid_i |-> seg_i.beats != '0);
  a_seg_aligned :
  assert property (seg_valid_i |-> seg_i.addr[BeatBits-1:0] == '0);
  a_seg_held :
  assert property (seg_valid_i && !seg_ready_o && !clear_i |=> seg_valid_i && $stable(seg_i));
  a_burst_held :
  assert property (burst_valid_o && !burst_ready_i && !clear_i && !drop_i |=>
    burst_valid_o && $stable(
      {burst_addr_o, burst_last_o, burst_beats_o, burst_kind_o}
  ));
  a_burst_beats :
  assert property (burst_valid_o |->
    burst_beats_o != '0 && burst_beats_o <= BurstWidth'(AxiMaxBurstBeats));
  a_burst_in_page :
  assert property (burst_valid_o |->
    burst_last_o[AddrWidth-1:PageBits] == burst_addr_o[AddrWidth-1:PageBits]
    && burst_last_o[PageBits-1:BeatBits]
       == burst_addr_o[PageBits-1:BeatBits] + offset_t'(burst_beats_o) - 1'b1);
`endif

endmodule
