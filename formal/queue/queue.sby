[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -G DescDepth=2 -G ComplDepth=3 --top ovf_client_queue_fv ovf_bus_pkg.sv ovf_pkg.sv ovf_fifo.sv ovf_client_queue.sv ovf_client_queue_check.sv ovf_client_queue_fv.sv
prep -top ovf_client_queue_fv
async2sync

[files]
../../rtl/ovf_bus_pkg.sv
../../rtl/ovf_pkg.sv
../../rtl/ovf_fifo.sv
../../rtl/ovf_client_queue.sv
../checkers/ovf_client_queue_check.sv
ovf_client_queue_fv.sv
