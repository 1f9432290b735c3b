SBY ?= sby

FORMAL_BUILD  := $(abspath $(BUILD))/formal
FORMAL_PROOFS := guard sched queue rd assoc assoc4 track

.PHONY: formal $(addprefix prove-,$(FORMAL_PROOFS))

# Every proof is unbounded (k-induction or abc pdr). formal/prove.sh fails
# on a timeout or an undecided engine.
formal: $(addprefix prove-,$(FORMAL_PROOFS)) formal-rdp
	@echo "formal passed"

$(addprefix prove-,$(FORMAL_PROOFS)): prove-%:
	formal/prove.sh $* $(FORMAL_BUILD)

# Checkers bound into unit testbenches
$(HOST_BUILD)/tb_client_queue/Vtb_client_queue: formal/checkers/ovf_client_queue_check.sv formal/checkers/ovf_client_queue_bind.sv
$(FRAME_BUILD)/tb_frame/Vtb_frame: formal/checkers/ovf_frame_rd_check.sv formal/checkers/ovf_frame_rd_bind.sv
$(GT_BUILD)/sim/sim: formal/checkers/ovf_gate_match_check.sv formal/checkers/ovf_gate_match_bind.sv
