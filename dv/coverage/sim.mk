# SIMULATOR BUILDS
# Every test simulator starts from random initial state and counts line and
# user coverage, so that the coverage report reads the runs of make test and
# nothing is simulated twice.
SIM_VFLAGS := --x-initial unique --x-assign unique --coverage-line --coverage-user

# Each build moves the simulator to <name>.bin and puts a script at <name>
# that adds the random-reset arguments and the build's seed to every run. The
# runs are started by make and by the scenario runners alike, and only the
# script sees them all. Each run writes its own coverage file into coverage/
# beside the script.

# Hashes of the sources, taken before Verilator reads them, so that a file
# edited during a build makes the coverage report fail. A simulator keeps
# them in <name>.sources.
# $(1) simulator, $(2) source files
define sim_sources
	@mkdir -p $(dir $(1))
	sha256sum $(sort $(filter %.sv %.svh %.v,$(2))) > $(1).sources.new
endef

# $(1) simulator, $(2) seed
define sim_wrap
	mv -f $(1) $(1).bin
	mv -f $(1).sources.new $(1).sources
	rm -rf $(dir $(1))coverage
	printf '%s\n' '#!/bin/sh' \
	  'here=$$(dirname "$$0")' \
	  'mkdir -p "$$here/coverage"' \
	  'exec "$$0.bin" +verilator+rand+reset+2 +verilator+seed+$(2) \' \
	  '  +verilator+coverage+file+"$$here/coverage/$$$$-$$(date +%s%N).dat" "$$@"' > $(1)
	chmod +x $(1)
endef
