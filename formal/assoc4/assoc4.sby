[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -G Clients=4 --top ovf_gate_match_fv ovf_bus_pkg.sv ovf_pkg.sv ovf_gate_pkg.sv ovf_prio_enc.sv ovf_sram_pkg.sv ovf_sram_1p.sv ovf_sram_decode.sv ovf_sram_tiles.sv ovf_gate_birth_stub.sv ovf_gate_match.sv ovf_gate_match_check.sv ovf_gate_match_bind.sv ovf_gate_match_fv.sv
prep -top ovf_gate_match_fv
async2sync

[files]
../../rtl/ovf_bus_pkg.sv
../../rtl/ovf_pkg.sv
../../rtl/ovf_gate_pkg.sv
../../rtl/ovf_prio_enc.sv
../../rtl/ovf_sram_pkg.sv
../../rtl/ovf_sram_1p.sv
../../rtl/ovf_sram_decode.sv
../../rtl/ovf_sram_tiles.sv
../assoc/ovf_gate_birth_stub.sv
../../rtl/ovf_gate_match.sv
../checkers/ovf_gate_match_check.sv
../checkers/ovf_gate_match_bind.sv
../assoc/ovf_gate_match_fv.sv
