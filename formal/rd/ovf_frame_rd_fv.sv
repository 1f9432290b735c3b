// Formal harness of one client's read bursts with a burst FIFO of two.
module ovf_frame_rd_fv
  import ovf_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   desc_fetch_i,
  input logic [  AddrWidth-1:0] desc_addr_i,
  input logic                   desc_kill_i,
  input logic                   load_go_i,
  input ovf_buffer_t            load_buffer_i,
  input logic [  AddrWidth-1:0] load_addr_i,
  input logic [DetCountWidth:0] load_beats_i,
  input ovf_buffer_mask_t       load_kill_i,
  input logic                   rd_req_ready_i,
  input logic                   rd_beat_valid_i,
  input logic [           63:0] rd_beat_data_i,
  input logic                   rd_beat_error_i
);

  localparam int unsigned Depth = 2;

  logic         desc_taken;
  logic         desc_busy;
  logic         desc_beat_valid;
  logic [  2:0] desc_beat_index;
  logic [ 63:0] desc_beat;
  logic         desc_beat_error;
  logic         load_busy;
  logic         load_beat_valid;
  ovf_buffer_t  load_beat_buffer;
  logic [ 63:0] load_beat;
  logic         load_error;
  logic         rd_req_valid;
  ovf_rd_req_t  rd_req;
  ovf_rd_beat_t rd_beat;
  logic         burst_open;
  logic         burst_last;

  assign rd_beat.data  = rd_beat_data_i;
  assign rd_beat.error = rd_beat_error_i;
  assign rd_beat.last  = burst_last;

  ovf_frame_rd #(
    .Depth(Depth)
  ) u_rd (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .desc_fetch_i     (desc_fetch_i),
    .desc_addr_i      (desc_addr_i),
    .desc_taken_o     (desc_taken),
    .desc_kill_i      (desc_kill_i),
    .desc_busy_o      (desc_busy),
    .desc_beat_valid_o(desc_beat_valid),
    .desc_beat_index_o(desc_beat_index),
    .desc_beat_o      (desc_beat),
    .desc_beat_error_o(desc_beat_error),
    .load_go_i        (load_go_i),
    .load_buffer_i    (load_buffer_i),
    .load_addr_i      (load_addr_i),
    .load_beats_i     (load_beats_i),
    .load_kill_i      (load_kill_i),
    .load_busy_o      (load_busy),
    .load_beat_valid_o(load_beat_valid),
    .load_beat_buffer_o(load_beat_buffer),
    .load_beat_o      (load_beat),
    .load_error_o     (load_error),
    .rd_req_valid_o   (rd_req_valid),
    .rd_req_o         (rd_req),
    .rd_req_ready_i   (rd_req_ready_i),
    .rd_beat_valid_i  (rd_beat_valid_i),
    .rd_beat_i        (rd_beat)
  );

  ovf_frame_rd_check #(
    .Depth(Depth)
  ) u_check (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .desc_taken_o     (desc_taken),
    .desc_kill_i      (desc_kill_i),
    .desc_beat_valid_o(desc_beat_valid),
    .desc_beat_index_o(desc_beat_index),
    .desc_beat_o      (desc_beat),
    .load_go_i        (load_go_i),
    .load_buffer_i    (load_buffer_i),
    .load_kill_i      (load_kill_i),
    .load_beat_valid_o(load_beat_valid),
    .load_beat_buffer_o(load_beat_buffer),
    .load_beat_o      (load_beat),
    .load_error_o     (load_error),
    .rd_req_valid_o   (rd_req_valid),
    .rd_req_o         (rd_req),
    .rd_req_ready_i   (rd_req_ready_i),
    .rd_beat_valid_i  (rd_beat_valid_i),
    .rd_beat_i        (rd_beat),
    .level_i          (u_rd.level_q),
    .burst_open_o     (burst_open),
    .burst_last_o     (burst_last)
  );

  // PORT AND FRAME CONTROL
  // The port answers bursts in order with the beat count asked for, and a
  // new list starts only once the last one is done. A fetch is left free,
  // because a soft reset drops one that frame_rd has not taken. Its address
  // is aligned, as the frame control checks it before the fetch.
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) start_q <= 1'b0;

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    assume (!rd_beat_valid_i || burst_open);
    assume (!load_go_i || !load_busy);
    assume (desc_addr_i[$clog2(DescBytes)-1:0] == '0);
  end

endmodule
