// Read bursts of one client's frame control and the steering of their beats.
module ovf_frame_rd
  import ovf_pkg::*, ovf_bus_pkg::*;
#(
  parameter int unsigned Depth = AxiMaxOutstanding
) (
  input logic clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Descriptor fetch
  input  logic                 desc_fetch_i,       // held until taken
  input  logic [AddrWidth-1:0] desc_addr_i,
  output logic                 desc_taken_o,
  input  logic                 desc_kill_i,
  output logic                 desc_busy_o,
  output logic                 desc_beat_valid_o,
  output logic [          2:0] desc_beat_index_o,
  output logic [         63:0] desc_beat_o,
  output logic                 desc_beat_error_o,

  // Detection list
  input  logic                   load_go_i,          // pulse
  input  ovf_buffer_t            load_buffer_i,
  input  logic [  AddrWidth-1:0] load_addr_i,
  input  logic [DetCountWidth:0] load_beats_i,
  input  ovf_buffer_mask_t       load_kill_i,        // frames whose beats are dropped
  output logic                   load_busy_o,
  output logic                   load_beat_valid_o,
  output ovf_buffer_t            load_beat_buffer_o,
  output logic [           63:0] load_beat_o,
  output logic                   load_error_o,       // pulse on the first error beat

  // Client read port
  output logic         rd_req_valid_o,
  output ovf_rd_req_t  rd_req_o,
  input  logic         rd_req_ready_i,
  input  logic         rd_beat_valid_i,
  input  ovf_rd_beat_t rd_beat_i
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned LevelWidth = $clog2(Depth + 1);
  localparam int unsigned BeatWidth = 5;
  localparam logic [BeatWidth-1:0] MaxBeats = BeatWidth'(AxiMaxBurstBeats);
  localparam int unsigned PageBits = $clog2(AxiBoundaryBytes);
  localparam int unsigned BeatBits = $clog2(AxiBeatBytes);
  localparam int unsigned RoomWidth = PageBits - BeatBits + 1;
  localparam logic [RoomWidth-1:0] PageBeats = RoomWidth'(AxiBoundaryBytes / AxiBeatBytes);

  typedef enum logic {
    KindDesc,
    KindDet
  } kind_e;

  typedef struct packed {
    kind_e                kind;
    ovf_buffer_t          buffer;  // frame of a list burst
    logic [BeatWidth-1:0] beats;
  } entry_t;

  // BURST FIFO
  entry_t                        entry_q        [Depth];
  logic        [      Depth-1:0] dead_q;
  logic        [   PtrWidth-1:0] head_q;
  logic        [   PtrWidth-1:0] tail_q;
  logic        [ LevelWidth-1:0] level_q;
  logic        [  BeatWidth-1:0] beat_q;

  // Staged request
  logic                          stage_valid_q;
  ovf_rd_req_t                   stage_q;
  kind_e                         stage_kind_q;
  ovf_buffer_t                   stage_buffer_q;

  // Detection list walk
  logic                          load_active_q;
  ovf_buffer_t                   load_buffer_q;
  logic        [  AddrWidth-1:0] load_addr_q;
  logic        [DetCountWidth:0] load_left_q;

  logic                          push;
  entry_t                        push_entry;
  ovf_rd_req_t                   push_req;
  logic                          pop;
  logic                          head_last;
  entry_t                        head;
  logic                          beat_error_det;
  logic        [      Depth-1:0] desc_entries;
  logic        [      Depth-1:0] det_entries;
  logic        [      Depth-1:0] live;
  logic        [      Depth-1:0] killed;
  logic        [  RoomWidth-1:0] page_room;
  logic        [  BeatWidth-1:0] load_burst;
  logic                          stage_killed;
  logic                          withdraw;
  logic                          walk_killed;
  logic                          walk_error;
  logic                          head_killed;

  assign head      = entry_q[head_q];
  assign head_last = (beat_q == head.beats - 1'b1);
  assign pop       = rd_beat_valid_i && (level_q != '0) && head_last;

  for (genvar e = 0; e < Depth; e++) begin : g_kind
    assign live[e]         = (PtrWidth'(e) - head_q) < PtrWidth'(level_q)
                           || (level_q == LevelWidth'(Depth));
    assign desc_entries[e] = live[e] && entry_q[e].kind == KindDesc;
    assign det_entries[e] = live[e] && entry_q[e].kind == KindDet;
    assign killed[e]       = det_entries[e] && load_kill_i[entry_q[e].buffer];
  end

  assign walk_killed = load_kill_i[load_buffer_q];
  assign walk_error  = beat_error_det && head.buffer == load_buffer_q;
  assign head_killed = load_kill_i[head.buffer];

  // ISSUE
  // A list burst stops at the page end, so the port never splits one of
  // these requests and a withdrawal cannot leave half of one behind.
  assign page_room = PageBeats - RoomWidth'(load_addr_q[PageBits-1:BeatBits]);

  always_comb begin
    load_burst = MaxBeats;
    if (load_left_q < (DetCountWidth + 1)'(AxiMaxBurstBeats)) begin
      load_burst = BeatWidth'(load_left_q);
    end
    if (page_room < RoomWidth'(load_burst)) begin
      load_burst = BeatWidth'(page_room);
    end
  end

  always_comb begin
    push       = 1'b0;
    push_entry = '0;
    push_req   = '0;
    if (!stage_valid_q && level_q != LevelWidth'(Depth)) begin
      if (desc_fetch_i) begin
        push             = 1'b1;
        push_entry.kind  = KindDesc;
        push_entry.beats = BeatWidth'(DescBeats);
        push_req.addr    = desc_addr_i;
        push_req.beats   = BeatWidth'(DescBeats);
      end else if (load_active_q && !walk_killed && !walk_error && load_left_q != '0) begin
        push              = 1'b1;
        push_entry.kind   = KindDet;
        push_entry.buffer = load_buffer_q;
        push_entry.beats  = load_burst;
        push_req.addr    = load_addr_q;
        push_req.beats   = load_burst;
      end
    end
  end

  // A request is staged with its FIFO entry and held until the port takes
  // it. When its frame ends first, it is withdrawn and its entry undone.
  // Nothing is pushed while a request is staged, so that entry is the newest.
  assign stage_killed = (stage_kind_q == KindDesc) ? desc_kill_i : load_kill_i[stage_buffer_q];
  assign withdraw     = stage_valid_q && !rd_req_ready_i && stage_killed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_q        <= '0;
      stage_kind_q   <= KindDesc;
      stage_buffer_q <= '0;
    end else if (push) begin
      stage_valid_q  <= 1'b1;
      stage_q        <= push_req;
      stage_kind_q   <= push_entry.kind;
      stage_buffer_q <= push_entry.buffer;
    end else if (rd_req_ready_i || withdraw) begin
      stage_valid_q <= 1'b0;
    end
  end

  assign desc_taken_o   = push && push_entry.kind == KindDesc;
  assign rd_req_valid_o = stage_valid_q;
  assign rd_req_o       = stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_active_q <= 1'b0;
      load_buffer_q <= '0;
      load_addr_q   <= '0;
      load_left_q   <= '0;
    end else if (load_go_i) begin
      load_active_q <= 1'b1;
      load_buffer_q <= load_buffer_i;
      load_addr_q   <= load_addr_i;
      load_left_q   <= load_beats_i;
    end else if (walk_killed || walk_error) begin
      load_active_q <= 1'b0;
      load_left_q   <= '0;
    end else if (push && push_entry.kind == KindDet) begin
      load_addr_q <= load_addr_q + AddrWidth'({push_entry.beats, 3'b000});
      load_left_q <= load_left_q - (DetCountWidth + 1)'(push_entry.beats);
      if (load_left_q == (DetCountWidth + 1)'(push_entry.beats)) begin
        load_active_q <= 1'b0;
      end
    end
  end

  // FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      level_q <= '0;
      beat_q  <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end else if (withdraw) begin
        tail_q <= tail_q - 1'b1;
      end
      if (rd_beat_valid_i && level_q != '0) begin
        beat_q <= pop ? '0 : beat_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      level_q <= level_q + LevelWidth'(push) - LevelWidth'(pop) - LevelWidth'(withdraw);
    end
  end

  // Entries are marked dead in place. The FIFO is a few flops, so the
  // marking is parallel and never a search.
  for (genvar e = 0; e < Depth; e++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[e] <= '0;
        dead_q[e]  <= 1'b0;
      end else if (push && tail_q == PtrWidth'(e)) begin
        entry_q[e] <= push_entry;
        dead_q[e]  <= 1'b0;
      end else if ((desc_kill_i && desc_entries[e]) || killed[e]
                || (beat_error_det && det_entries[e] && entry_q[e].buffer == head.buffer)) begin
        dead_q[e] <= 1'b1;
      end
    end
  end

  // STEERING
  logic head_dead;

  assign head_dead = dead_q[head_q];
  assign beat_error_det = rd_beat_valid_i && (level_q != '0) && !head_dead && !head_killed
                       && head.kind == KindDet && rd_beat_i.error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_beat_valid_o <= 1'b0;
      desc_beat_index_o <= '0;
      desc_beat_o       <= '0;
      desc_beat_error_o <= 1'b0;
      load_beat_valid_o  <= 1'b0;
      load_beat_buffer_o <= '0;
      load_beat_o        <= '0;
      load_error_o       <= 1'b0;
    end else begin
      desc_beat_valid_o <= rd_beat_valid_i && (level_q != '0) && !head_dead && !desc_kill_i
                         && head.kind == KindDesc;
      desc_beat_index_o <= beat_q[2:0];
      desc_beat_o <= rd_beat_i.data;
      desc_beat_error_o <= rd_beat_i.error;
      load_beat_valid_o <= rd_beat_valid_i && (level_q != '0) && !head_dead && !head_killed
                         && head.kind == KindDet && !rd_beat_i.error;
      load_beat_buffer_o <= head.buffer;
      load_beat_o <= rd_beat_i.data;
      load_error_o <= beat_error_det;
    end
  end

  assign desc_busy_o = (desc_entries != '0);
  assign load_busy_o = load_active_q || (det_entries != '0) || load_beat_valid_o || load_error_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  beat_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_beat_valid_i |-> level_q != '0)
  else $error("read beat without an issued burst");

  beat_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_beat_valid_i && level_q != '0 |-> rd_beat_i.last == head_last)
  else $error("read beat count disagrees with the burst");

  request_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o && !rd_req_ready_i && !stage_killed
                   |=> rd_req_valid_o && $stable(rd_req_o))
  else $error("read request dropped before it was taken");

  request_withdrawn_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o && !rd_req_ready_i && stage_killed |=> !rd_req_valid_o)
  else $error("read request of an ended frame still offered");

  // The staged burst is not issued, so a beat belongs to an older one
  beat_issued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_beat_valid_i && stage_valid_q |-> level_q > LevelWidth'(1))
  else $error("read beat for a burst not yet taken");

  request_in_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o
                   |-> RoomWidth'(rd_req_o.addr[PageBits-1:BeatBits]) + RoomWidth'(rd_req_o.beats)
                       <= PageBeats)
  else $error("read request crosses a 4 KB page");

  request_beats_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o |-> rd_req_o.beats != '0 && rd_req_o.beats <= MaxBeats)
  else $error("read request of a bad length");

  // A list beat reaches only the buffer of the burst that asked for it
  beat_own_buffer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_beat_valid_i && level_q != '0 && head.kind == KindDet
                   |=> !load_beat_valid_o || load_beat_buffer_o == $past(head.buffer))
  else $error("list beat steered to another buffer");

  killed_beat_dropped_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_beat_valid_i && level_q != '0 && (head_dead || head_killed)
                   |=> !load_beat_valid_o && !load_error_o)
  else $error("beat of an ended frame reached the store");

  one_list_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_go_i |-> det_entries == '0 && !load_active_q)
  else $error("list load started while another one is in flight");

  if (Depth != (1 << PtrWidth)) begin : g_depth_check
    $error("burst FIFO depth must be a power of two");
  end
`endif

endmodule
