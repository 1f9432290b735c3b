[tasks]
s16m2
s32m8
s32m16

[options]
mode prove
depth 4
s32m16: timeout 900
~s32m16: timeout 900

[engines]
smtbmc bitwuzla

[script]
s16m2: read_slang -D FORMAL -D SYNTHESIS -G StreamBeats=16 -G MaxBursts=2 --top ovf_rdp_axi_wr_fv ovf_bus_pkg.sv ovf_rdp_pkg.sv ovf_fifo.sv ovf_prio_enc.sv ovf_rr_arb.sv ovf_rdp_axi_split.sv ovf_rdp_axi_wr.sv ovf_rdp_axi_wr_fv.sv
s32m8: read_slang -D FORMAL -D SYNTHESIS -G StreamBeats=32 -G MaxBursts=8 --top ovf_rdp_axi_wr_fv ovf_bus_pkg.sv ovf_rdp_pkg.sv ovf_fifo.sv ovf_prio_enc.sv ovf_rr_arb.sv ovf_rdp_axi_split.sv ovf_rdp_axi_wr.sv ovf_rdp_axi_wr_fv.sv
s32m16: read_slang -D FORMAL -D SYNTHESIS -G StreamBeats=32 -G MaxBursts=16 --top ovf_rdp_axi_wr_fv ovf_bus_pkg.sv ovf_rdp_pkg.sv ovf_fifo.sv ovf_prio_enc.sv ovf_rr_arb.sv ovf_rdp_axi_split.sv ovf_rdp_axi_wr.sv ovf_rdp_axi_wr_fv.sv
prep -top ovf_rdp_axi_wr_fv
async2sync

[files]
../../rtl/ovf_bus_pkg.sv
../../rtl/rdp/ovf_rdp_pkg.sv
../../rtl/ovf_fifo.sv
../../rtl/ovf_prio_enc.sv
../../rtl/ovf_rr_arb.sv
../../rtl/rdp/ovf_rdp_axi_split.sv
../../rtl/rdp/ovf_rdp_axi_wr.sv
ovf_rdp_axi_wr_fv.sv
