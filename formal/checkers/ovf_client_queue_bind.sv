// Binds the queue order checker into every client queue.
bind ovf_client_queue ovf_client_queue_check #(
  .Cfg(Cfg)
) u_order_check (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .watch_i      (1'b1),
  .push_valid_i (push_valid_i),
  .push_entry_i (push_entry_i),
  .push_ok_o    (push_ok_o),
  .desc_valid_o (desc_valid_o),
  .desc_entry_o (desc_entry_o),
  .desc_pop_i   (desc_pop_i),
  .compl_push_i (compl_push_i),
  .compl_entry_i(compl_entry_i),
  .compl_valid_o(compl_valid_o),
  .compl_head_o (compl_head_o),
  .compl_pop_i  (compl_pop_i),
  .desc_level_o (desc_level_o),
  .compl_level_o(compl_level_o)
);
