// Formal harness of the range-Doppler descriptor and completion queues.
module ovf_rdp_queue_fv
  import ovf_rdp_pkg::*;
#(
  parameter int unsigned DescDepth  = 4,
  parameter int unsigned ComplDepth = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic watch_i,      // follow the next accepted push
  input logic push_i,
  input logic push_mark_i,
  input logic desc_pop_i,
  input logic post_i,
  input logic post_mark_i,
  input logic compl_pop_i
);

  localparam ovf_rdp_cfg_t Cfg = '{
    MaxRangeFft: 512,
    MaxDopplerFft: 256,
    DescQueueDepth: DescDepth,
    ComplQueueDepth: ComplDepth,
    AxiAddrWidth: 40,
    AxiIdWidth: 4
  };
  localparam int unsigned CountWidth = $clog2(DescDepth + ComplDepth + 2);

  typedef logic [CountWidth-1:0] count_t;

  // Entries differ in one bit, so an entry taken out of turn shows whenever
  // the watched one carries a mark that the other does not.
  logic [AddrWidth-1:0] push_addr;
  rdp_compl_t           post_data;
  logic                 push_ready;
  logic                 desc_valid;
  logic [AddrWidth-1:0] desc_addr;
  logic                 compl_valid;
  rdp_compl_t           compl_head;
  logic [          3:0] desc_level;
  logic [          3:0] compl_level;
  logic                 busy;

  always_comb begin
    push_addr     = AddrWidth'(push_mark_i);
    post_data     = '0;
    post_data.tag = 32'(post_mark_i);
  end

  ovf_rdp_queue #(
    .Cfg(Cfg)
  ) u_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (push_i),
    .push_addr_i  (push_addr),
    .push_ready_o (push_ready),
    .desc_valid_o (desc_valid),
    .desc_addr_o  (desc_addr),
    .desc_pop_i   (desc_pop_i),
    .post_i       (post_i),
    .post_data_i  (post_data),
    .compl_valid_o(compl_valid),
    .compl_head_o (compl_head),
    .compl_pop_i  (compl_pop_i),
    .desc_level_o (desc_level),
    .compl_level_o(compl_level),
    .busy_o       (busy)
  );

  // SEQUENCER
  // One frame runs at a time. It is popped from a non-empty queue while no
  // frame runs, and posted in a later cycle.
  logic start_q = 1'b1;
  logic running;

  always_ff @(posedge clk_i) start_q <= 1'b0;

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    assume (!desc_pop_i || (desc_valid && !running));
    assume (!post_i || (running && !desc_pop_i));
  end

  // OCCUPANCY
  logic   push;
  logic   compl_pop;
  count_t desc_count_q;
  count_t frames_q;
  count_t compl_count_q;

  assign push      = push_i && push_ready;
  assign compl_pop = compl_pop_i && compl_valid;
  assign running   = frames_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_count_q  <= '0;
      frames_q      <= '0;
      compl_count_q <= '0;
    end else begin
      desc_count_q  <= desc_count_q + count_t'(push) - count_t'(desc_pop_i);
      frames_q      <= frames_q + count_t'(desc_pop_i) - count_t'(post_i);
      compl_count_q <= compl_count_q + count_t'(post_i) - count_t'(compl_pop);
    end
  end

  // WATCHED ENTRY
  // Every entry ahead of the watched one leaves each stage before it does.
  typedef enum logic [1:0] {
    WatchIdle,
    WatchDesc,
    WatchFrame,
    WatchCompl
  } watch_e;

  watch_e               watch_q;
  count_t               ahead_q;
  logic                 desc_seen_q;
  logic                 compl_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q      <= WatchIdle;
      ahead_q      <= '0;
      desc_seen_q  <= 1'b0;
      compl_seen_q <= 1'b0;
    end else begin
      unique case (watch_q)
        WatchIdle: begin
          if (watch_i && push) begin
            watch_q     <= WatchDesc;
            ahead_q     <= desc_count_q - count_t'(desc_pop_i);
            desc_seen_q <= push_mark_i;
          end
        end
        WatchDesc: begin
          if (desc_pop_i && ahead_q == '0) begin
            watch_q <= WatchFrame;
          end else if (desc_pop_i) begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
        WatchFrame: begin
          if (post_i) begin
            watch_q      <= WatchCompl;
            ahead_q      <= compl_count_q - count_t'(compl_pop);
            compl_seen_q <= post_mark_i;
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
  logic levels_match;
  logic one_frame;
  logic reservation_held;
  logic post_has_room;
  logic push_rule;
  logic busy_rule;

  assign desc_in_order    = !(watch_q == WatchDesc && desc_pop_i && ahead_q == '0)
                         || desc_addr == AddrWidth'(desc_seen_q);
  assign compl_in_order   = !(watch_q == WatchCompl && compl_pop && ahead_q == '0)
                         || compl_head.tag == 32'(compl_seen_q);
  assign levels_match     = desc_level == 4'(desc_count_q) && compl_level == 4'(compl_count_q)
                         && desc_valid == (desc_count_q != '0)
                         && compl_valid == (compl_count_q != '0);
  assign one_frame        = frames_q <= count_t'(1) && u_queue.running_q == running;
  assign reservation_held = desc_count_q + frames_q + compl_count_q <= count_t'(ComplDepth);
  assign post_has_room    = !post_i || compl_count_q < count_t'(ComplDepth);
  assign push_rule        = push_ready == (desc_count_q < count_t'(DescDepth)
                                           && desc_count_q + frames_q + compl_count_q
                                              < count_t'(ComplDepth));
  assign busy_rule        = busy == (desc_count_q != '0 || running);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (desc_in_order);
      assert (compl_in_order);
      assert (levels_match);
      assert (one_frame);
      assert (reservation_held);
      assert (post_has_room);
      assert (push_rule);
      assert (busy_rule);
    end
  end

endmodule
