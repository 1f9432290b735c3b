`verilator_config
// The shared package defines constants for every unit and for software, so a
// single build leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*/ovf_pkg.sv"
