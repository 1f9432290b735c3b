// Binds the read steering checker into every client's burst FIFO.
bind ovf_frame_rd ovf_frame_rd_check #(
  .Depth(Depth)
) u_steering_check (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .desc_taken_o     (desc_taken_o),
  .desc_kill_i      (desc_kill_i),
  .desc_beat_valid_o(desc_beat_valid_o),
  .desc_beat_index_o(desc_beat_index_o),
  .desc_beat_o      (desc_beat_o),
  .load_go_i        (load_go_i),
  .load_buffer_i    (load_buffer_i),
  .load_kill_i      (load_kill_i),
  .load_beat_valid_o(load_beat_valid_o),
  .load_beat_buffer_o(load_beat_buffer_o),
  .load_beat_o      (load_beat_o),
  .load_error_o     (load_error_o),
  .rd_req_valid_o   (rd_req_valid_o),
  .rd_req_o         (rd_req_o),
  .rd_req_ready_i   (rd_req_ready_i),
  .rd_beat_valid_i  (rd_beat_valid_i),
  .rd_beat_i        (rd_beat_i),
  .level_i          (level_q),
  .burst_open_o     (),
  .burst_last_o     ()
);
