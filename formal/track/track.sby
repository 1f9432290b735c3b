[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top ovf_track_mgr_fv ovf_bus_pkg.sv ovf_pkg.sv ovf_prio_enc.sv ovf_sram_1p_stub.sv ovf_track_out_stub.sv ovf_track_finish.sv ovf_track_mgr.sv ovf_track_mgr_fv.sv
prep -top ovf_track_mgr_fv
async2sync

[files]
../../rtl/ovf_bus_pkg.sv
../../rtl/ovf_pkg.sv
../../rtl/ovf_prio_enc.sv
ovf_sram_1p_stub.sv
ovf_track_out_stub.sv
../../rtl/ovf_track_finish.sv
../../rtl/ovf_track_mgr.sv
ovf_track_mgr_fv.sv
