[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top ovf_rdp_axi_fv ovf_bus_pkg.sv ovf_rdp_pkg.sv ovf_fifo.sv ovf_prio_enc.sv ovf_rr_arb.sv ovf_sram_2p_stub.sv ovf_rdp_axi_split.sv ovf_rdp_axi_rd.sv ovf_rdp_axi_wr.sv ovf_rdp_axi.sv ovf_rdp_axi_fv.sv
prep -top ovf_rdp_axi_fv
async2sync

[files]
../../rtl/ovf_bus_pkg.sv
../../rtl/rdp/ovf_rdp_pkg.sv
../../rtl/ovf_fifo.sv
../../rtl/ovf_prio_enc.sv
../../rtl/ovf_rr_arb.sv
ovf_sram_2p_stub.sv
../../rtl/rdp/ovf_rdp_axi_split.sv
../../rtl/rdp/ovf_rdp_axi_rd.sv
../../rtl/rdp/ovf_rdp_axi_wr.sv
../../rtl/rdp/ovf_rdp_axi.sv
ovf_rdp_axi_fv.sv
