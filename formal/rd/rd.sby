[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top ovf_frame_rd_fv ovf_bus_pkg.sv ovf_pkg.sv ovf_frame_rd.sv ovf_frame_rd_check.sv ovf_frame_rd_fv.sv
prep -top ovf_frame_rd_fv
async2sync

[files]
../../rtl/ovf_bus_pkg.sv
../../rtl/ovf_pkg.sv
../../rtl/ovf_frame_rd.sv
../checkers/ovf_frame_rd_check.sv
ovf_frame_rd_fv.sv
