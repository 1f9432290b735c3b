# Packages first
rtl/rdp/ovf_rdp_pkg.sv
rtl/rdp/ovf_rdp_twiddle_pkg.sv
# Units
rtl/rdp/ovf_rdp_addr.sv
rtl/rdp/ovf_rdp_axi.sv
rtl/rdp/ovf_rdp_axi_rd.sv
rtl/rdp/ovf_rdp_axi_split.sv
rtl/rdp/ovf_rdp_axi_wr.sv
rtl/rdp/ovf_rdp_cfar.sv
rtl/rdp/ovf_rdp_cfar_columns.sv
rtl/rdp/ovf_rdp_cfar_doppler.sv
rtl/rdp/ovf_rdp_cfar_ring.sv
rtl/rdp/ovf_rdp_cfar_test.sv
rtl/rdp/ovf_rdp_cfar_walk.sv
rtl/rdp/ovf_rdp_check.sv
rtl/rdp/ovf_rdp_fft.sv
rtl/rdp/ovf_rdp_fft_butterfly.sv
rtl/rdp/ovf_rdp_fft_delay.sv
rtl/rdp/ovf_rdp_fft_reorder.sv
rtl/rdp/ovf_rdp_fft_stage.sv
rtl/rdp/ovf_rdp_fft_twiddle.sv
rtl/rdp/ovf_rdp_integ.sv
rtl/rdp/ovf_rdp_queue.sv
rtl/rdp/ovf_rdp_records.sv
rtl/rdp/ovf_rdp_regs.sv
rtl/rdp/ovf_rdp_seq.sv
rtl/rdp/ovf_rdp_tile.sv
rtl/rdp/ovf_rdp_window.sv
