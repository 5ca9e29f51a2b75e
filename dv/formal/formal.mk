# Formal proofs at the formal size, one property file per group
#
# Every task of every file runs, and a failed, undecided or timed-out task
# fails its group. Use make -k -j8 formal to run all groups side by side.

FORMAL_BUILD := $(BUILD)/formal
FORMAL_GROUPS := cells order pushout fit progress
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_GROUPS))

.PHONY: formal $(FORMAL_TARGETS)

formal: $(FORMAL_TARGETS)

# ABC hangs when TMPDIR is long or TERM is unset or dumb, so both are set here.
$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	+@TMPDIR=/tmp TERM=xterm sby -f --prefix $(FORMAL_BUILD)/$* dv/formal/utm_$*.sby \
	  > $(FORMAL_BUILD)/$*.log 2>&1; result=$$?; \
	  for status in $(FORMAL_BUILD)/$*_*/status; do \
	    echo "$$(basename $$(dirname $$status)): $$(cat $$status)"; \
	  done; \
	  exit $$result
