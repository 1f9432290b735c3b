[tasks]
d4c4
d1c1
d2c5
d8c3

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
d4c4: read_slang -D FORMAL -D SYNTHESIS -G DescDepth=4 -G ComplDepth=4 --top ovf_rdp_queue_fv ovf_rdp_pkg.sv ovf_fifo.sv ovf_rdp_queue.sv ovf_rdp_queue_fv.sv
d1c1: read_slang -D FORMAL -D SYNTHESIS -G DescDepth=1 -G ComplDepth=1 --top ovf_rdp_queue_fv ovf_rdp_pkg.sv ovf_fifo.sv ovf_rdp_queue.sv ovf_rdp_queue_fv.sv
d2c5: read_slang -D FORMAL -D SYNTHESIS -G DescDepth=2 -G ComplDepth=5 --top ovf_rdp_queue_fv ovf_rdp_pkg.sv ovf_fifo.sv ovf_rdp_queue.sv ovf_rdp_queue_fv.sv
d8c3: read_slang -D FORMAL -D SYNTHESIS -G DescDepth=8 -G ComplDepth=3 --top ovf_rdp_queue_fv ovf_rdp_pkg.sv ovf_fifo.sv ovf_rdp_queue.sv ovf_rdp_queue_fv.sv
prep -top ovf_rdp_queue_fv
async2sync

[files]
../../rtl/rdp/ovf_rdp_pkg.sv
../../rtl/ovf_fifo.sv
../../rtl/rdp/ovf_rdp_queue.sv
ovf_rdp_queue_fv.sv
