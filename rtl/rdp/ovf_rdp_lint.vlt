`verilator_config
// The shared packages define constants for every unit and for software, so a
// single build leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*/ovf_bus_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ovf_rdp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ovf_rdp_twiddle_pkg.sv"
