// Steering checker of one client's read bursts against a shadow of the bursts asked for.
module ovf_frame_rd_check
  import ovf_pkg::*, ovf_bus_pkg::*;
#(
  parameter int unsigned Depth      = AxiMaxOutstanding,
  parameter int unsigned LevelWidth = $clog2(Depth + 1)
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 desc_taken_o,
  input logic                 desc_kill_i,
  input logic                 desc_beat_valid_o,
  input logic [          2:0] desc_beat_index_o,
  input logic [         63:0] desc_beat_o,
  input logic                 load_go_i,
  input ovf_buffer_t          load_buffer_i,
  input ovf_buffer_mask_t     load_kill_i,
  input logic                 load_beat_valid_o,
  input ovf_buffer_t          load_beat_buffer_o,
  input logic [         63:0] load_beat_o,
  input logic                 load_error_o,
  input logic                 rd_req_valid_o,
  input ovf_rd_req_t          rd_req_o,
  input logic                 rd_req_ready_i,
  input logic                 rd_beat_valid_i,
  input ovf_rd_beat_t         rd_beat_i,
  input logic [LevelWidth-1:0] level_i,         // bursts in the FIFO of frame_rd
  output logic                burst_open_o,   // a taken burst awaits beats
  output logic                burst_last_o    // the next beat ends it
);

  localparam int unsigned Slots = Depth + 1;
  localparam int unsigned CountWidth = $clog2(Slots + 1);
  localparam int unsigned PageBits = $clog2(AxiBoundaryBytes);
  localparam int unsigned BeatBits = $clog2(AxiBeatBytes);
  localparam int unsigned RoomWidth = PageBits - BeatBits + 1;
  localparam logic [RoomWidth-1:0] PageBeats = RoomWidth'(AxiBoundaryBytes / AxiBeatBytes);

  typedef logic [CountWidth-1:0] count_t;

  // SHADOW OF THE BURSTS
  // A burst enters when its request first shows on the port, which is one
  // cycle after frame_rd queued it, and the cycle of desc_taken_o tells its
  // kind. A list burst belongs to the buffer of the last load_go_i. The port
  // returns bursts in request order. A request that leaves the port without
  // being taken is withdrawn, and it was the newest burst.
  ovf_buffer_t       walk_buffer_q;
  ovf_buffer_t       req_buffer_q;
  logic              req_shown_q;
  logic              req_desc_q;
  logic              req_killed_q;   // the request shown was not taken and its frame had ended
  logic              load_ended_q;   // a detection burst queued with the error is part of the ended list
  logic              is_desc_q  [Slots];
  ovf_buffer_t       buffer_q   [Slots];
  logic              dead_q     [Slots];
  logic      [  4:0] beats_q    [Slots];
  count_t            count_q;
  count_t            taken_q;
  logic      [  4:0] beat_q;

  logic              arrive;
  logic              take;
  logic              withdraw;
  logic              beat;
  logic              head_live;
  logic              head_desc;
  logic              head_last;
  logic              error_ends_load;
  logic              desc_expected;
  logic              load_expected;
  logic              error_expected;

  assign arrive    = rd_req_valid_o && !req_shown_q;
  assign take      = rd_req_valid_o && rd_req_ready_i;
  assign withdraw  = req_shown_q && !rd_req_valid_o;
  assign beat      = rd_beat_valid_i && taken_q != '0;
  assign head_live = !dead_q[0];
  assign head_desc = is_desc_q[0];
  assign head_last = beat_q == beats_q[0] - 1'b1;

  assign burst_open_o = taken_q != '0;
  assign burst_last_o = head_last;

  assign error_ends_load = beat && head_live && !head_desc && !load_kill_i[buffer_q[0]]
                        && rd_beat_i.error;
  assign desc_expected   = beat && head_live && head_desc && !desc_kill_i;
  assign load_expected   = beat && head_live && !head_desc && !load_kill_i[buffer_q[0]]
                        && !rd_beat_i.error;
  assign error_expected  = error_ends_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_buffer_q <= '0;
      req_buffer_q  <= '0;
      req_shown_q   <= 1'b0;
      req_desc_q    <= 1'b0;
      req_killed_q  <= 1'b0;
      load_ended_q  <= 1'b0;
    end else begin
      req_shown_q  <= rd_req_valid_o && !rd_req_ready_i;
      req_killed_q <= rd_req_valid_o && !rd_req_ready_i
                   && (req_desc_q ? desc_kill_i : load_kill_i[req_buffer_q]);
      load_ended_q <= error_ends_load;
      if (load_go_i) begin
        walk_buffer_q <= load_buffer_i;
      end
      if (!rd_req_valid_o) begin
        req_desc_q   <= desc_taken_o;
        req_buffer_q <= walk_buffer_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        is_desc_q[s] <= 1'b0;
        buffer_q[s]  <= '0;
        dead_q[s]    <= 1'b0;
        beats_q[s]   <= '0;
      end
      count_q <= '0;
      taken_q <= '0;
      beat_q  <= '0;
    end else begin
      logic   pop;
      count_t index;

      pop = beat && head_last;

      // Ends of a frame kill what it has asked for
      for (int s = 0; s < Slots; s++) begin
        if (count_t'(s) < count_q) begin
          if (is_desc_q[s] ? desc_kill_i : (load_kill_i[buffer_q[s]] || error_ends_load)) begin
            dead_q[s] <= 1'b1;
          end
        end
      end

      if (arrive) begin
        index            = count_q;
        is_desc_q[index] <= req_desc_q;
        buffer_q[index]  <= req_buffer_q;
        beats_q[index]   <= rd_req_o.beats;
        dead_q[index]    <= req_desc_q ? desc_kill_i : (load_kill_i[req_buffer_q] || error_ends_load || load_ended_q);
      end

      if (pop) begin
        for (int s = 0; s + 1 < Slots; s++) begin
          is_desc_q[s] <= is_desc_q[s+1];
          buffer_q[s]  <= buffer_q[s+1];
          beats_q[s]   <= beats_q[s+1];
          dead_q[s]    <= dead_q[s+1]
                       || (count_t'(s + 1) < count_q
                           && (is_desc_q[s+1] ? desc_kill_i : (load_kill_i[buffer_q[s+1]] || error_ends_load)));
        end
        if (arrive) begin
          index            = count_q - 1'b1;
          is_desc_q[index] <= req_desc_q;
        buffer_q[index]  <= req_buffer_q;
          beats_q[index]   <= rd_req_o.beats;
          dead_q[index]    <= req_desc_q ? desc_kill_i : (load_kill_i[req_buffer_q] || error_ends_load || load_ended_q);
        end
      end

      count_q <= count_q + count_t'(arrive) - count_t'(pop) - count_t'(withdraw);
      taken_q <= taken_q + count_t'(take) - count_t'(pop);
      if (beat) begin
        beat_q <= pop ? '0 : beat_q + 1'b1;
      end
    end
  end

  // EXPECTED OUTPUTS, ONE CYCLE AFTER THE BEAT
  logic        desc_expected_q;
  logic        load_expected_q;
  logic        error_expected_q;
  logic [ 2:0] index_expected_q;
  logic [63:0] data_expected_q;
  ovf_buffer_t buffer_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_expected_q  <= 1'b0;
      load_expected_q  <= 1'b0;
      error_expected_q <= 1'b0;
      index_expected_q <= '0;
      data_expected_q  <= '0;
      buffer_expected_q <= '0;
    end else begin
      desc_expected_q  <= desc_expected;
      load_expected_q  <= load_expected;
      error_expected_q <= error_expected;
      index_expected_q <= beat_q[2:0];
      data_expected_q  <= rd_beat_i.data;
      buffer_expected_q <= buffer_q[0];
    end
  end

  // PROPERTIES
  logic desc_steered;
  logic load_steered;
  logic error_steered;
  logic shadow_fits;
  logic withdrawn_on_kill;
  logic in_page;
  logic level_matches;

  assign desc_steered  = desc_beat_valid_o == desc_expected_q
                      && (!desc_expected_q
                          || (desc_beat_o == data_expected_q && desc_beat_index_o == index_expected_q));
  assign load_steered  = load_beat_valid_o == load_expected_q
                      && (!load_expected_q
                          || (load_beat_o == data_expected_q && load_beat_buffer_o == buffer_expected_q));
  assign error_steered = load_error_o == error_expected_q;
  assign shadow_fits   = count_q <= count_t'(Depth) && taken_q <= count_q;
  assign withdrawn_on_kill = withdraw == req_killed_q;
  // frame_rd counts a burst from its push and drops a withdrawn one at once.
  // The shadow follows a cycle later, when the port shows either.
  assign level_matches = count_t'(level_i) == count_q + count_t'(arrive) - count_t'(withdraw);
  assign in_page       = !rd_req_valid_o
                      || RoomWidth'(rd_req_o.addr[PageBits-1:BeatBits]) + RoomWidth'(rd_req_o.beats)
                         <= PageBeats;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= rst_ni;
    if (rst_ni && started_q) begin
      assert (desc_steered);
      assert (load_steered);
      assert (error_steered);
      assert (shadow_fits);
      assert (withdrawn_on_kill);
      assert (in_page);
      assert (level_matches);
    end
  end
`else
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  desc_steered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q |-> desc_beat_valid_o == desc_expected_q
                   && (!desc_expected_q
                       || (desc_beat_o == data_expected_q && desc_beat_index_o == index_expected_q)))
  else $error("descriptor beat not steered from its own burst");

  load_steered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q |-> load_beat_valid_o == load_expected_q
                   && (!load_expected_q
                       || (load_beat_o == data_expected_q && load_beat_buffer_o == buffer_expected_q)))
  else $error("detection beat not steered from its own burst");

  error_steered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q |-> load_error_o == error_expected_q)
  else $error("load error not from a live detection burst");

  shadow_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Depth) && taken_q <= count_q)
  else $error("more bursts asked for than the burst FIFO holds");

  withdrawn_on_kill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) withdraw == req_killed_q)
  else $error("read request withdrawn without an end, or kept after one");

  in_page_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_page)
  else $error("read request crosses a 4 KB page");

  level_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q |-> level_matches)
  else $error("burst FIFO level differs from the bursts asked for");
`endif

endmodule
