// Order and reservation checker of one client's descriptor and completion queues.
module ovf_client_queue_check
  import ovf_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input logic            clk_i,
  input logic            rst_ni,
  input logic            watch_i,        // follow the next accepted push
  input logic            push_valid_i,
  input ovf_desc_entry_t push_entry_i,
  input logic            push_ok_o,
  input logic            desc_valid_o,
  input ovf_desc_entry_t desc_entry_o,
  input logic            desc_pop_i,
  input logic            compl_push_i,
  input ovf_compl_t      compl_entry_i,
  input logic            compl_valid_o,
  input ovf_compl_t      compl_head_o,
  input logic            compl_pop_i,
  input logic [     2:0] desc_level_o,
  input logic [     2:0] compl_level_o
);

  localparam int unsigned DescDepth = Cfg.DescQueueDepth;
  localparam int unsigned ComplDepth = Cfg.ComplQueueDepth;
  localparam int unsigned CountWidth = $clog2(DescDepth + ComplDepth + 2);

  typedef logic [CountWidth-1:0] count_t;

  // A watched entry is followed from its push through the descriptor queue,
  // the frame in flight and the completion queue. Every entry ahead of it
  // must leave each stage before it does. A completion in the cycle of a pop
  // with no frame in flight belongs to the popped descriptor.
  typedef enum logic [1:0] {
    WatchIdle,
    WatchDesc,
    WatchFrame,
    WatchCompl
  } watch_e;

  logic            push;
  logic            compl_pop;
  count_t          desc_count_q;
  count_t          frames_q;
  count_t          compl_count_q;
  watch_e          watch_q;
  count_t          ahead_q;
  ovf_desc_entry_t desc_seen_q;
  ovf_compl_t      compl_seen_q;

  assign push      = push_valid_i && push_ok_o;
  assign compl_pop = compl_pop_i && compl_valid_o;

  // OCCUPANCY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_count_q  <= '0;
      frames_q      <= '0;
      compl_count_q <= '0;
    end else begin
      desc_count_q  <= desc_count_q + count_t'(push) - count_t'(desc_pop_i);
      frames_q      <= frames_q + count_t'(desc_pop_i) - count_t'(compl_push_i);
      compl_count_q <= compl_count_q + count_t'(compl_push_i) - count_t'(compl_pop);
    end
  end

  // WATCHED ENTRY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q      <= WatchIdle;
      ahead_q      <= '0;
      desc_seen_q  <= '0;
      compl_seen_q <= '0;
    end else begin
      unique case (watch_q)
        WatchIdle: begin
          if (watch_i && push) begin
            watch_q     <= WatchDesc;
            ahead_q     <= desc_count_q - count_t'(desc_pop_i);
            desc_seen_q <= push_entry_i;
          end
        end
        WatchDesc: begin
          if (desc_pop_i && ahead_q == '0 && compl_push_i && frames_q == '0) begin
            watch_q      <= WatchCompl;
            ahead_q      <= compl_count_q - count_t'(compl_pop);
            compl_seen_q <= compl_entry_i;
          end else if (desc_pop_i && ahead_q == '0) begin
            watch_q <= WatchFrame;
            ahead_q <= frames_q - count_t'(compl_push_i);
          end else if (desc_pop_i) begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
        WatchFrame: begin
          if (compl_push_i && ahead_q == '0) begin
            watch_q      <= WatchCompl;
            ahead_q      <= compl_count_q - count_t'(compl_pop);
            compl_seen_q <= compl_entry_i;
          end else if (compl_push_i) begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
        WatchCompl: begin
          if (compl_pop && ahead_q == '0) begin
            watch_q <= WatchIdle;
          end else if (compl_pop) begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
        default: watch_q <= WatchIdle;
      endcase
    end
  end

  // PROPERTIES
  logic desc_in_order;
  logic compl_in_order;
  logic desc_level_ok;
  logic compl_level_ok;
  logic compl_room;
  logic reservation_ok;
  logic compl_for_frame;

  assign desc_in_order   = !(watch_q == WatchDesc && desc_pop_i && ahead_q == '0)
                        || desc_entry_o == desc_seen_q;
  assign compl_in_order  = !(watch_q == WatchCompl && compl_pop && ahead_q == '0)
                        || compl_head_o == compl_seen_q;
  assign desc_level_ok   = desc_level_o == 3'(desc_count_q);
  assign compl_level_ok  = compl_level_o == 3'(compl_count_q);
  assign compl_room      = !compl_push_i || compl_count_q < count_t'(ComplDepth) || compl_pop;
  assign reservation_ok  = desc_count_q + frames_q + compl_count_q <= count_t'(ComplDepth);
  assign compl_for_frame = !compl_push_i || frames_q != '0 || desc_pop_i;

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (desc_in_order);
      assert (compl_in_order);
      assert (desc_level_ok);
      assert (compl_level_ok);
      assert (compl_room);
      assert (reservation_ok);
      assert (compl_for_frame);
    end
  end
`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  desc_in_order_a :
  assert property (watch_q == WatchDesc && desc_pop_i && ahead_q == '0 |-> desc_entry_o == desc_seen_q)
  else $error("descriptor popped out of push order");

  compl_in_order_a :
  assert property (watch_q == WatchCompl && compl_pop && ahead_q == '0 |-> compl_head_o == compl_seen_q)
  else $error("completion popped out of frame order");

  desc_level_a :
  assert property (desc_level_o == 3'(desc_count_q))
  else $error("descriptor level disagrees with pushes and pops");

  compl_level_a :
  assert property (compl_level_o == 3'(compl_count_q))
  else $error("completion level disagrees with pushes and pops");

  compl_room_a :
  assert property (compl_push_i |-> compl_count_q < count_t'(ComplDepth) || compl_pop)
  else $error("completion pushed into a full queue");

  reservation_a :
  assert property (desc_count_q + frames_q + compl_count_q <= count_t'(ComplDepth))
  else $error("more frames accepted than completion entries");

  compl_for_frame_a :
  assert property (compl_push_i |-> frames_q != '0 || desc_pop_i)
  else $error("completion without a frame in flight");
`endif

endmodule
