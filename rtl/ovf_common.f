# Shared by the Overfall blocks: bus types, RAM wrappers, FIFO and arbiters
rtl/ovf_bus_pkg.sv
rtl/ovf_sram_pkg.sv
rtl/ovf_fifo.sv
rtl/ovf_prio_enc.sv
rtl/ovf_rr_arb.sv
rtl/ovf_sram_1p.sv
rtl/ovf_sram_2p.sv
rtl/ovf_sram_decode.sv
rtl/ovf_sram_tiles.sv
