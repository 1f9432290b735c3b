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
# Port delays are counted from the clock pin of one flop of the unit, so
# that an input is launched and an output captured on the unit's own clock
# tree, as by the neighbouring units of the block. A minimum delay with the
# measured tree latency added would hold one number for both corners, and a
# virtual port clock loses its latency once the flow propagates the clocks
# after clock tree synthesis. The reference pin is written back with every
# stage's constraints and follows the tree at each corner. OpenSTA keeps one
# reference pin per port delay, so the maximum delays count from it as well.
set reference ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match sg13g2_df* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference $pin
    break
  }
}
if {$reference eq ""} {
  error "unit.sdc: no flop clock pin to count the port delays from"
}

set inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay  -max [expr 0.40 * $clk_period] -clock clk -reference_pin $reference $inputs
set_output_delay -max [expr 0.40 * $clk_period] -clock clk -reference_pin $reference [all_outputs]

# The fastest driver of a unit input is a flop of a neighbouring unit with no
# logic behind it (clock to Q at the fast corner, about 0.1 ns). The fastest
# receiver of an output is a flop of a neighbouring unit that needs its hold
# time after the clock.
set_input_delay  -min 0.1 -clock clk -reference_pin $reference $inputs
set_output_delay -min 0.0 -clock clk -reference_pin $reference [all_outputs]

# Reset is released synchronously by the SoC's reset controller and reaches
# every unit straight from the block's port.
set_input_delay  -max [expr 0.40 * $clk_period] -clock clk -reference_pin $reference [get_ports rst_ni]
set_input_delay  -min 0.1 -clock clk -reference_pin $reference [get_ports rst_ni]

# PORT DRIVERS IN THE BLOCK
# No unit input comes straight from SRAM read data. Each unit that holds a
# macro registers the read data itself (track rows and holders here, the
# candidate lists and held positions in ovf_gate), so the 9 ns macro access
# stays inside one unit run.
#   lane        Instruction fields from the sequencer's instruction flops,
#               and the next bus register index from the microcode ROM,
#               loaded into the lane's own copy of it. The issue strobe,
#               bus_i and the residual write pass logic in the engine.
#               bus_data_o is a register file read behind that copy, and
#               write-back data leaves from the FMA result flops.
#   mx_engine   Steps from the scheduler's eng_req_o multiplexer and the
#               top's hold gates, frame contexts from frame controller flops,
#               the measurement ready and results from flops of ovf_meas and
#               residuals from the end of its residual pipeline. Batches,
#               the birth detection, gate_done_i and gate_rsp_i from flops
#               of ovf_gate or a few gates over them.
#               gate_done_i and gate_rsp_i are registered here before any
#               use, so they reach no output and no lane issue. trk_ready_i
#               is a compare in the track manager of this unit's request
#               with the rows the finish phase still holds. The sequencer's
#               issue decision takes trk_ready_i, meas_ready_i and
#               batch_valid_i through a few gates to step_done_o,
#               batch_ack_o, fin_valid_o and the lanes' issue_i, and the
#               batch wait takes batch_valid_i on to trk_valid_o and
#               meas_valid_o. The birth detection reaches meas_req_o and
#               fin_req_o through a multiplexer. Every other output leaves
#               from flops, from the lanes or from multiplexers behind flops.
#   part_guard  Staged partitions and commits from register file flops, the
#               next contents of the AXI check slots from the pick flops of
#               the AXI manager, loaded into the guard's own copies of the
#               slots on a load and a valid from a few gates there. The busy
#               sources of each client come from register flops (enable),
#               the frame controller (frame and soft reset busy, flops and a
#               few gates), the client queue's flops (descriptor valid) and
#               the AXI manager's counter compares (outstanding flags).
#               Partitions and faults leave from flops, the check results
#               and the refusals from a compare behind the slot copies.
#   sched       Quantum and weights from register flops, step requests from
#               the frame controllers (flops and a few gates), engine ready
#               from the engine's busy flop, done from engine logic, the
#               response from engine flops, the finish drain from a state
#               compare in the track manager and the list busy flag from a
#               flop of ovf_gate. eng_req_o and step_rsp_o are plain
#               multiplexers of inputs. eng_valid_o, eng_accept_o and
#               step_grant_o are the issue state gated by the turn holder's
#               step valid and kind, the drain, the list busy flag and, for
#               the last two, the engine ready.
#   track_mgr   Engine and gate requests from decode logic and multiplexers
#               in those units, partitions and commits from flops. The
#               arbiter output goes to the track SRAM pins after the
#               partition check, which is made here against the guard's
#               partition flops. Row data leave through the depth
#               multiplexer behind the flops that follow the track macros.
#   gate_match  Mostly flops of ovf_gate and the list word from the flop
#               behind the list SRAM. Start, client and slot reset are
#               decoded from ovf_gate state and engine step signals. The
#               list reads leave from flops, the first read of a step from
#               the pick of the lowest registered group of the free-slot
#               search, and both reach the list SRAM pins through a
#               multiplexer in ovf_gate.
#   apb_regs    The APB request straight from the block's port. Status,
#               levels and counters from flops and a few gates of the queues,
#               frame controllers, scheduler and guard, active partitions
#               and the guard's faults from the guard's flops, the track
#               faults from flops of the track manager, commit_ready_i from
#               a few gates in the guard. Both faults go straight into the
#               fault flops. The request is decoded in its setup phase into
#               flops, which also take the registers that only APB writes
#               change. Settings and the push entry leave from flops. The
#               push, pop, clear and commit strobes are PSEL and PENABLE over
#               decode flops, with soft_reset_busy_i in the push and
#               commit_ready_i in the commit. PRDATA is the registered read
#               data and a multiplexer of the status inputs selected by
#               flops, PSLVERR the registered checks and the refusals by
#               push_ok_i, soft_reset_busy_i and commit_ready_i, both gated
#               by PSEL and PENABLE. PREADY is rst_ni through a buffer.
#   client_queue
#               Push, pop and interrupt clear strobes from a few gates over
#               PSEL, PENABLE and decode flops of ovf_apb_regs, the push
#               entry from its flops. Enables from register flops, the
#               descriptor pop from a few gates of the frame controller over
#               this unit's desc_valid_o, completions and soft_reset_busy_i
#               from frame controller flops. The queue
#               heads are multiplexers behind the FIFO flops, levels, counts
#               and the interrupt status leave from flops, push_ok_o from
#               gates over those flops.
#   axi_mgr     AXI responses straight from the block's port, into the
#               response registers. Read requests from flops of the frame
#               controllers, write requests and beats from multiplexers
#               behind flops of the track manager, the check results from the
#               guard's compare behind its slot copies. AR, AW and W leave
#               from the address and data registers, read beats and write
#               responses from the response registers, the outstanding flags
#               from compares of counters. The arbiter and the 4 KB split
#               load a pick register, and the next contents of the check
#               slots leave from it. The request readies and the next slot
#               valids are a few gates over the request valids and the pick
#               and slot flops, the slot loads a few gates over the AR or AW
#               ready and the slot flops. RREADY and BREADY are rst_ni
#               through a buffer, and rst_ni gates the R and B valids.
#   frame_ctl   The descriptor queue head from the client queue's flops, read
#               beats from the AXI manager's response registers, registered
#               again here. The read request ready from a few gates of the
#               AXI manager over its pick flops and this unit's request
#               valid, step handshakes from the scheduler, slot, birth and
#               output state from the gate unit and the track manager, load
#               results from the detection store. Requests, steps, list
#               beats, contexts, completions and clears leave from flops or
#               compares of flops, the load start from a few gates over
#               flops.
#   det_store   List beats, limits, clears and the buffer indices from flops
#               of the frame controller, the load start from a few gates over
#               its flops. Read enables and addresses from ovf_gate logic,
#               the read of a BIRTH detection from the engine's step accept
#               and the scheduler's eng_req_o through a few gates there, the
#               mark block from a compare of the window edge with this
#               unit's fences_o. They reach the buffer and mark SRAM pins
#               through an address multiplexer. Read data leave from the flop
#               behind the buffer macros (read latency two in the block), the
#               marks and the run buffer's count and fences from flops, the
#               rejected count through a multiplexer behind flops.
#   rdp_regs    The APB request straight from the block's port. The busy
#               flags from a gate over the descriptor queue's flops and from
#               a flop of the sequencer, the post from a state compare of
#               the sequencer and its status from a multiplexer behind
#               sequencer flops, the queue's ready, head and levels from its
#               FIFO flops and a few gates. The post and its status go into
#               the interrupt and counter flops. Window and interrupt leave
#               from flops and gates over flops. The push, pop, soft reset
#               and coefficient strobes are decoded from the APB access and
#               the busy flags without a flop, and PRDATA and PSLVERR are the
#               read multiplexer and checks over the flops and status inputs.
#               PREADY is rst_ni through a buffer.
#   rdp_seq     Every read beat from the output FIFO of the AXI manager, and
#               the FFT input and output handshakes from the window, the FFT
#               and the output stage, taken by the state, the descriptor
#               words and the vector counters. Pass settings and the
#               descriptor leave from flops, start and clear from state
#               compares.
#   rdp_tile    Every read beat from the output FIFO of the AXI manager,
#               pass settings, start and clear from the sequencer, the
#               sample ready from the window. The beat ready is a compare of
#               the beat's kind and a few gates over this unit's flops and
#               clear_i, the samples leave through a multiplexer behind the
#               beat and output FIFOs.
# A few ports still pass through a unit without a flop: the scheduler's
# eng_req_o and step_rsp_o multiplexers and its start hold from step_valid_i,
# step_req_i, fin_drain_i, list_busy_i and eng_ready_i to eng_valid_o,
# eng_accept_o and step_grant_o (a multiplexer, a compare of the step kind
# and a few gates), the engine's issue decision on trk_ready_i, meas_ready_i
# and batch_valid_i, the six busy sources to commit_ready_o of the guard (an
# OR and one gate), and the engine and gate request to ready paths of the
# track manager. In the host units, PSEL, PENABLE and the status inputs
# reach PRDATA, PSLVERR and the strobes of ovf_apb_regs, enable_i and
# soft_reset_busy_i reach push_ok_o and irq_enable_i reaches irq_o of the
# client queue, and in the AXI manager the request valids reach the request
# readies and the next check slot valids, the AR and AW readies the check slot
# loads and the W ready wr_beat_ready_o, each through a few gates. In frame
# control desc_valid_i and global_enable_i reach desc_pop_o and has_work_o,
# and in the detection store load_beat_valid_i reaches load_done_o (one gate).
# In the range-Doppler engine queue_busy_i and seq_busy_i reach PRDATA,
# PSLVERR and the strobes of ovf_rdp_regs as the APB request does, and the
# beat kind and clear_i reach rd_beat_ready_o of ovf_rdp_tile. Such a path
# has 20% of the period here. The whole path, from the driving flop through
# both units, is timed by make synth on the full build.

set_load 0.01 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $inputs
