SBY ?= sby

FORMAL_BUILD  := $(abspath $(BUILD))/formal
FORMAL_PROOFS := guard sched queue rd assoc

.PHONY: formal $(addprefix prove-,$(FORMAL_PROOFS))

# Every proof but assoc is unbounded (k-induction or abc pdr). The
# association proof is a bounded model check of depth 20, because abc pdr
# does not close on it within half an hour. formal/prove.sh fails on a
# timeout or an undecided engine.
formal: $(addprefix prove-,$(FORMAL_PROOFS))
	@echo "formal passed"

$(addprefix prove-,$(FORMAL_PROOFS)): prove-%:
	formal/prove.sh $* $(FORMAL_BUILD)

# Checkers bound into unit testbenches
$(HOST_BUILD)/tb_client_queue/Vtb_client_queue: formal/checkers/ovf_client_queue_check.sv formal/checkers/ovf_client_queue_bind.sv
$(FRAME_BUILD)/tb_frame/Vtb_frame: formal/checkers/ovf_frame_rd_check.sv formal/checkers/ovf_frame_rd_bind.sv
$(GT_BUILD)/sim/sim: formal/checkers/ovf_gate_match_check.sv formal/checkers/ovf_gate_match_bind.sv
