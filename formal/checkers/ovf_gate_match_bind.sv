// Binds the one-to-one checker into the association matching unit.
bind ovf_gate_match ovf_gate_match_check #(
  .Cfg(Cfg)
) u_one_to_one_check (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .client_clear_i   (client_clear_i),
  .pass_start_i     (pass_start_i),
  .slot_reset_i     (slot_reset_i),
  .slot_reset_slot_i(slot_reset_slot_i),
  .accept_i         (state_q == MatchDecide && wins),
  .displace_i       (displaces),
  .client_i         (ClientWidth'(client_q)),
  .slot_i           (slot_q),
  .det_i            (offer_q.key.addr),
  .loser_i          (holder_q.slot),
  .holds_i          (holds_q)
);
