[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top ovf_gate_match_fv -f rtl/ovf_common.f rtl/ovf_pkg.sv rtl/ovf_gate_pkg.sv ovf_gate_birth_stub.sv rtl/ovf_gate_match.sv ovf_gate_match_check.sv ovf_gate_match_bind.sv ovf_gate_match_fv.sv
prep -top ovf_gate_match_fv
async2sync

[files]
rtl ../../rtl
ovf_gate_birth_stub.sv
../checkers/ovf_gate_match_check.sv
../checkers/ovf_gate_match_bind.sv
ovf_gate_match_fv.sv
