[tasks]
b16m2
b64m8

[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc bitwuzla

[script]
b16m2: read_slang -D FORMAL -D SYNTHESIS -G BufferBeats=16 -G MaxBursts=2 --top ovf_rdp_axi_rd_fv ovf_bus_pkg.sv ovf_rdp_pkg.sv ovf_fifo.sv ovf_sram_2p_stub.sv ovf_rdp_axi_split.sv ovf_rdp_axi_rd.sv ovf_rdp_axi_rd_fv.sv
b64m8: read_slang -D FORMAL -D SYNTHESIS -G BufferBeats=64 -G MaxBursts=8 --top ovf_rdp_axi_rd_fv ovf_bus_pkg.sv ovf_rdp_pkg.sv ovf_fifo.sv ovf_sram_2p_stub.sv ovf_rdp_axi_split.sv ovf_rdp_axi_rd.sv ovf_rdp_axi_rd_fv.sv
prep -top ovf_rdp_axi_rd_fv
async2sync

[files]
../../rtl/ovf_bus_pkg.sv
../../rtl/rdp/ovf_rdp_pkg.sv
../../rtl/ovf_fifo.sv
../rdp_axi/ovf_sram_2p_stub.sv
../../rtl/rdp/ovf_rdp_axi_split.sv
../../rtl/rdp/ovf_rdp_axi_rd.sv
ovf_rdp_axi_rd_fv.sv
