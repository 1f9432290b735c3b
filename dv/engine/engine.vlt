`verilator_config
// The shared package declares constants for every unit
lint_off -rule UNUSEDPARAM -file "*/ovf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ovf_bus_pkg.sv"
