-f rtl/ovf_common.f
# Packages first
rtl/ovf_pkg.sv
rtl/ovf_gate_pkg.sv
rtl/ovf_meas_pkg.sv
rtl/ovf_meas_table_pkg.sv
rtl/ovf_meas_ucode_pkg.sv
# Units
rtl/ovf_apb_regs.sv
rtl/ovf_axi_issue.sv
rtl/ovf_axi_mgr.sv
rtl/ovf_axi_rd.sv
rtl/ovf_axi_resp.sv
rtl/ovf_axi_wr.sv
rtl/ovf_client_queue.sv
rtl/ovf_det_store.sv
rtl/ovf_fma.sv
rtl/ovf_fma_lzc.sv
rtl/ovf_fma_mul.sv
rtl/ovf_frame_check.sv
rtl/ovf_frame_ctl.sv
rtl/ovf_frame_end.sv
rtl/ovf_frame_load.sv
rtl/ovf_frame_next.sv
rtl/ovf_frame_rd.sv
rtl/ovf_frame_run.sv
rtl/ovf_frame_walk.sv
rtl/ovf_gate.sv
rtl/ovf_gate_cand.sv
rtl/ovf_gate_birth.sv
rtl/ovf_gate_port.sv
rtl/ovf_gate_scan.sv
rtl/ovf_gate_match.sv
rtl/ovf_gate_slots.sv
rtl/ovf_lane.sv
rtl/ovf_meas.sv
rtl/ovf_meas_fadd.sv
rtl/ovf_meas_octant.sv
rtl/ovf_meas_pack.sv
rtl/ovf_meas_recip.sv
rtl/ovf_meas_reduce.sv
rtl/ovf_meas_residual.sv
rtl/ovf_meas_xadd.sv
rtl/ovf_meas_xmul.sv
rtl/ovf_mx_engine.sv
rtl/ovf_part_guard.sv
rtl/ovf_sched.sv
rtl/ovf_track_finish.sv
rtl/ovf_track_mgr.sv
rtl/ovf_track_out.sv
rtl/ovf_ucode_rom.sv
rtl/ovf_useq.sv
