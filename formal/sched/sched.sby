[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL --top ovf_sched_formal ovf_bus_pkg.sv ovf_pkg.sv ovf_sched.sv ovf_sched_formal.sv
prep -top ovf_sched_formal
async2sync

[files]
../../rtl/ovf_bus_pkg.sv
../../rtl/ovf_pkg.sv
../../rtl/ovf_sched.sv
ovf_sched_formal.sv
