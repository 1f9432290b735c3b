SBY ?= sby

RDP_FORMAL_BUILD := $(abspath $(BUILD))/formal

.PHONY: formal-rdp prove-rdp-queue prove-rdp-axi prove-rdp-axi-rd prove-rdp-axi-wr \
  prove-rdp-axi-wr-full

formal-rdp: prove-rdp-queue prove-rdp-axi
	@echo "formal-rdp passed"

# Runs one SymbiYosys task: $(1) proof folder, $(2) task. A counterexample
# listed in formal/known_failures.txt is reported and passes. A timeout, an
# induction that does not close or a broken run fails whether listed or not.
define rdp_prove
	@mkdir -p $(RDP_FORMAL_BUILD)
	@name=$(1)$(if $(2),_$(2)); work=$(RDP_FORMAL_BUILD)/$$name; began=$$(date +%s); \
	(cd formal/$(1) && $(SBY) -f -d $$work $(1).sby $(2)) > $$work.log 2>&1; \
	seconds=$$(( $$(date +%s) - began )); \
	status=$$(awk '{print $$1; exit}' $$work/status 2>/dev/null); \
	reason=$$(awk -v name=$$name '$$1 == name {$$1 = ""; print; exit}' formal/known_failures.txt); \
	if grep -q "is used but has no driver" $$work.log; then \
	  echo "FAIL $$name: an instance port is undriven, see $$work.log"; exit 1; \
	fi; \
	case $${status:-ERROR} in \
	  PASS) echo "PASS $$name in $$seconds s" ;; \
	  FAIL) grep -m3 "failed assertion" $$work.log; \
	    if [ -n "$$reason" ]; then echo "XFAIL $$name in $$seconds s:$$reason"; \
	    else echo "FAIL $$name in $$seconds s, see $$work.log"; exit 1; fi ;; \
	  *) echo "FAIL $$name: $${status:-ERROR} after $$seconds s, see $$work.log"; exit 1 ;; \
	esac
endef

# Queue depths: the default, the smallest, and two uneven pairs
prove-rdp-queue:
	$(call rdp_prove,rdp_queue,d4c4)
	$(call rdp_prove,rdp_queue,d1c1)
	$(call rdp_prove,rdp_queue,d2c5)
	$(call rdp_prove,rdp_queue,d8c3)

# The manager as built, for the burst fields, holds, issue after an error or
# a stop, WSTRB and response ready
prove-rdp-axi: prove-rdp-axi-rd prove-rdp-axi-wr
	$(call rdp_prove,rdp_axi)

# Read side at a buffer of one burst and at 64 beats with 8 bursts
prove-rdp-axi-rd:
	$(call rdp_prove,rdp_axi_rd,b16m2)
	$(call rdp_prove,rdp_axi_rd,b64m8)

# Write side at its smallest and with the stream FIFOs as built
prove-rdp-axi-wr:
	$(call rdp_prove,rdp_axi_wr,s16m2)
	$(call rdp_prove,rdp_axi_wr,s32m8)

# Write side as built, with 16 bursts. It takes three to four minutes, so
# formal-rdp leaves it out.
prove-rdp-axi-wr-full:
	$(call rdp_prove,rdp_axi_wr,s32m16)
