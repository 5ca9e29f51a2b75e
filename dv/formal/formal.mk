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
# dv/formal/known_issues.list names it with exactly that outcome. A listed
# task that passes fails it too, so that its line is taken out.
FORMAL_KNOWN := dv/formal/known_issues.list
FORMAL_OUTCOMES := fail undecided timeout

# Outcome of a result line of run_task.sh: pass, one of FORMAL_OUTCOMES, or
# nothing for any other line (an error, no status, not run). Only sby's own
# stop at the task's limit is a timeout, not the outer kill of a hung sby.
FORMAL_ENDS := (unbounded|depth-[0-9]+) +[0-9]+ +
formal_outcome = sed -E -n \
  -e "s/^$(1) +(PASS|FAIL\(expected, step [0-9]+\)) +$(FORMAL_ENDS)[0-9]+$$/pass/p" \
  -e "s/^$(1) +FAIL \(rc 2\) +$(FORMAL_ENDS)-$$/fail/p" \
  -e "s/^$(1) +UNKNOWN \(rc 4\) +$(FORMAL_ENDS)-$$/undecided/p" \
  -e "s/^$(1) +TIMEOUT \(rc 8\) +$(FORMAL_ENDS)-$$/timeout/p"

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
	    outcome=$$(echo "$$line" | $(call formal_outcome,$$task)); \
	    excused=$$(awk -v task=$$task '$$1 == task { print $$2; exit }' $(FORMAL_KNOWN) 2> /dev/null); \
	    if [ "$$outcome" = pass ]; then \
	      [ -z "$$excused" ] || { echo "  passes, so its line in $(FORMAL_KNOWN) must go"; failed=1; }; \
	    elif [ -z "$$excused" ]; then \
	      failed=1; \
	    elif [ "$$outcome" = "$$excused" ]; then \
	      echo "  known issue, $$excused: $$(sed -n "s/^$$task  *$$excused  *//p" $(FORMAL_KNOWN))"; \
	    else \
	      echo "  fails, because $(FORMAL_KNOWN) excuses only its $$excused"; \
	      failed=1; \
	    fi; \
	  done; \
	  awk -v tasks=" $(subst /,_,$(FORMAL_TASKS)) " -v outcomes=" $(FORMAL_OUTCOMES) " ' \
	    /^#/ || NF == 0 { next } \
	    NF < 3 || $$1 !~ /^[a-z][a-z0-9_]*$$/ { \
	      print FILENAME ":" FNR ": expected a task, its outcome and the reason"; bad = 1; next } \
	    index(tasks, " " $$1 " ") == 0 { print FILENAME ":" FNR ": no task " $$1; bad = 1 } \
	    index(outcomes, " " $$2 " ") == 0 { print FILENAME ":" FNR ": unknown outcome " $$2; bad = 1 } \
	    seen[$$1]++ { print FILENAME ":" FNR ": " $$1 " is listed twice"; bad = 1 } \
	    END { exit bad }' $(FORMAL_KNOWN) || failed=1; \
	  echo "formal: $$(( $$(date +%s) - start )) seconds"; \
	  exit $$failed

$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@dv/formal/run_task.sh $(FORMAL_BUILD) $(subst -, ,$*)
