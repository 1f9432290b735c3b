# Structural checks after read_slang: every one must pass.
yosys hierarchy -check
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert -noinit -nolatches
yosys stat
