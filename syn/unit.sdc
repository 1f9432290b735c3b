set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]

# UNIT PORT BUDGET
# A unit's ports face other units of the block, not the chip. Every unit gets
# the same split: 40% of the period is taken outside the unit before each
# input and 40% after each output, so a port that is registered on one side
# leaves the other side 60% of the cycle. A path that is combinational in
# both the driving and the receiving unit is not covered by a unit run and is
# timed only by make synth on the full build.
#
# The flops of the neighbouring units hang on the same clock tree as the
# unit's own flops, so port delays are counted from a virtual clock that
# reaches them late by a tree latency. The value is the smallest leaf
# latency measured in the scheduler's layout, 0.20 ns at the fast corner
# (0.42 ns at the slow corner). It moves every budget by the same amount: an
# input starts 0.20 ns later and an output ends 0.20 ns later, and a path
# through the unit keeps its 20% of the period. Taking the smallest latency
# keeps the hold check of every input at least as hard as in the block.
set tree_latency 0.20
create_clock -name ports -period $clk_period
set_clock_latency $tree_latency [get_clocks ports]
set_clock_uncertainty 0.25 [get_clocks ports]

set inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay  -max [expr 0.40 * $clk_period] -clock ports $inputs
set_output_delay -max [expr 0.40 * $clk_period] -clock ports [all_outputs]

# The fastest driver of a unit input is a flop of a neighbouring unit with no
# logic behind it (clock to Q at the fast corner, about 0.1 ns). The fastest
# receiver of an output is a flop of a neighbouring unit that needs its hold
# time after the clock.
set_input_delay  -min 0.1 -clock ports $inputs
set_output_delay -min 0.0 -clock ports [all_outputs]

# Reset is released synchronously by the SoC's reset controller and reaches
# every unit straight from the block's port.
set_input_delay  -max [expr 0.40 * $clk_period] -clock ports [get_ports rst_ni]
set_input_delay  -min 0.1 -clock ports [get_ports rst_ni]

# PORT DRIVERS IN THE BLOCK
# No unit input comes straight from SRAM read data. Each unit that holds a
# macro registers the read data itself (track rows and holders here, the
# candidate lists and held positions in ovf_gate), so the 9 ns macro access
# stays inside one unit run.
#   lane        Instruction fields from the sequencer's instruction flops.
#               The issue strobe, bus_i and the residual write pass logic in
#               the engine, and bus_i may carry another lane's bus_data_o,
#               which is a register file read behind bus_addr_i. Write-back
#               data leaves from the FMA result flops.
#   part_guard  Staged partitions and commits from register file flops, AXI
#               checks from the slot flops of the AXI manager, the track
#               check from the track manager's arbiter (logic). Partitions
#               leave from flops. The check results are logic, and
#               trk_chk_ok_o reaches the request pin of the track SRAM.
#   sched       Quantum and weights from register flops, step requests from
#               the frame controllers (flops and a few gates), engine ready
#               and done from engine logic, the response from engine flops.
#               eng_req_o and step_rsp_o are plain multiplexers of inputs.
#   track_mgr   Engine and gate requests from decode logic and multiplexers
#               in those units, partitions and commits from flops. The
#               arbiter output goes to the track SRAM address pins and, as
#               chk_slot_o, to the partition guard, whose answer comes back
#               on chk_ok_i. Row data, slot valid bits and records leave from
#               flops.
#   gate_match  Mostly flops of ovf_gate and the list word from the flop
#               behind the list SRAM. Start, client and slot reset are
#               decoded from ovf_gate state and engine step signals.
#               list_req_o, list_slot_o and list_word_o drive the list SRAM
#               pins through a multiplexer, pos_o the position SRAM.
# Some ports pass through a unit without a flop: the partition checks
# (*_chk_*_i to *_chk_ok_o), the track check request (eng_req_i and
# gate_req_i to chk_*_o), the lane's bus read (bus_addr_i to bus_data_o) and
# the free slot search of gate_match (slot_valid_i to list_slot_o). The split
# leaves such a path 20% of the period, less than its compare, search or
# read multiplexer needs, so a unit run reports it as failing. The budget
# stays the same for every unit. The whole path, from the driving flop
# through both units, is timed only by make synth on the full build.

set_load 0.01 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $inputs
