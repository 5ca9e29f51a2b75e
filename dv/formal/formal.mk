# Formal proofs at the formal size, one make target per task of each property file

FORMAL_BUILD := $(BUILD)/formal
FORMAL_GROUPS := cells order pushout fit progress
FORMAL_JOBS ?= $(JOBS)

# Tasks of a group, read from the [tasks] section of its file
formal_tasks = $(shell sed -n '/^\[tasks\]/,/^\[/s/^\([a-z][a-z0-9_]*\).*/\1/p' dv/formal/utm_$(1).sby)

FORMAL_TASKS := $(foreach group,$(FORMAL_GROUPS),$(addprefix $(group)/,$(call formal_tasks,$(group))))
FORMAL_TARGETS := $(addprefix formal-,$(subst /,-,$(FORMAL_TASKS)))

# The longest tasks start first, in this order, so that none of them starts last
FORMAL_LONGEST := formal-fit-counts formal-progress-bound_queue formal-order-queues \
  formal-progress-bound_class formal-order-rules formal-fit-unfit
FORMAL_FIRST := $(foreach target,$(FORMAL_LONGEST),$(filter $(target),$(FORMAL_TARGETS)))

.PHONY: formal $(FORMAL_TARGETS)

# Every task runs side by side. A task that fails, times out or is left
# undecided fails the target, after the table of all results, unless
# dv/formal/known_issues.list names it with its reason.
FORMAL_KNOWN := dv/formal/known_issues.list

formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.result
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_FIRST) \
	    $(filter-out $(FORMAL_FIRST),$(FORMAL_TARGETS)); \
	  failed=0; \
	  printf '%-28s %-34s %-10s %6s %9s\n' task result bound seconds processor; \
	  for task in $(subst /,_,$(FORMAL_TASKS)); do \
	    line=$$(cat $(FORMAL_BUILD)/$$task.result 2> /dev/null) || line=$$(printf '%-28s %s' $$task "NOT RUN"); \
	    echo "$$line"; \
	    reason=$$(sed -n "s/^$$task  *//p" $(FORMAL_KNOWN)); \
	    if echo "$$line" | grep -Eq "^$$task +(PASS|FAIL\(expected, step [0-9]+\)) " && \
	       ! echo "$$line" | grep -q '(rc '; then \
	      [ -z "$$reason" ] || echo "  passes, so its line in $(FORMAL_KNOWN) can go"; \
	    elif [ -n "$$reason" ]; then \
	      echo "  known issue: $$reason"; \
	    else \
	      failed=1; \
	    fi; \
	  done; \
	  for task in $$(sed -n 's/^\([a-z][a-z0-9_]*\) .*/\1/p' $(FORMAL_KNOWN)); do \
	    case " $(subst /,_,$(FORMAL_TASKS)) " in \
	      *" $$task "*) ;; \
	      *) echo "$(FORMAL_KNOWN) names no task $$task"; failed=1 ;; \
	    esac; \
	  done; \
	  echo "formal: $$(( $$(date +%s) - start )) seconds"; \
	  exit $$failed

$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@dv/formal/run_task.sh $(FORMAL_BUILD) $(subst -, ,$*)
