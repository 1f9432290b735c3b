[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top ovf_part_guard_fv ovf_bus_pkg.sv ovf_pkg.sv ovf_part_guard.sv ovf_part_guard_fv.sv
prep -top ovf_part_guard_fv

[files]
../../rtl/ovf_bus_pkg.sv
../../rtl/ovf_pkg.sv
../../rtl/ovf_part_guard.sv
ovf_part_guard_fv.sv
