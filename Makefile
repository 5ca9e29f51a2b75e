# Lint, elaboration, tests and synthesis of the traffic manager

TOP := utm_top
RTL := rtl/utm_top.f
MACRO_MODELS := rtl/sim_macros.f
SDC := syn/$(TOP).sdc
BUILD := build
JOBS ?= $(shell nproc)
TESTS ?=

# Shipped builds
SIZES := full small
DEFINES_full :=
DEFINES_small := +define+UTM_SMALL

include tools/tools.mk

.PHONY: ci tools-present lint elab test coverage mutants synth clean

ci: tools-present
	$(MAKE) -k lint elab test coverage formal mutants

# EDA tools are installed with the machine, never by apt
tools-present:
	@for tool in verilator slang sby yosys eqy $(EDA_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on PATH, and apt cannot supply it"; exit 1; }; \
	done

# Lint
lint: $(foreach size,$(SIZES),lint-verilator-$(size) lint-slang-$(size))

lint-verilator-%:
	verilator --lint-only -Wall --top-module $(TOP) $(DEFINES_$*) \
	  rtl/lint_waivers.vlt -F $(MACRO_MODELS) -F $(RTL)

lint-slang-%:
	slang -q --top $(TOP) -Werror $(DEFINES_$*) \
	  -F rtl/lint_waivers_slang.f -F $(MACRO_MODELS) -F $(RTL)

# Whole-design checks of synthesis
elab: $(foreach size,$(SIZES),elab-$(size))

elab-%:
	$(ELAB) --top $(TOP) $(DEFINES_$*) -F $(RTL)

# Tests on both simulators
test:
	$(TEST_RUNNER) -j $(JOBS) --build $(BUILD)/test $(TESTS)

# Line, branch and cover point coverage of the test list under Verilator,
# merged from the runs of test when they were made from the same sources
coverage:
	$(TEST_RUNNER) -j $(JOBS) --coverage --reuse $(BUILD)/test --build $(BUILD)/coverage

# Planted faults of the units in dv/mutants/joined.list, each on its own copy of rtl/
mutants:
	python3 dv/mutants/run.py -j $(JOBS) --joined --simulators $(MUTANT_SIMULATOR) --build $(BUILD)/mutants

# Proofs at the formal size
include dv/formal/formal.mk

# Synthesis at the slow corner
synth:
	$(SYNTH)

clean:
	rm -rf $(BUILD)

# Layout at the layout size, equivalence of its routed netlist, gate-level runs
LAYOUT_DEFINES := +define+UTM_LAYOUT
PNR_BUILD := $(BUILD)/pnr
PNR_CONFIG := syn/config.mk

# Lint of the layout size by hand: lint-verilator-layout lint-slang-layout
DEFINES_layout := $(LAYOUT_DEFINES)

include tools/pnr.mk

.PHONY: pnr equiv gate

$(PNR_NETLIST): $(wildcard rtl/*.sv rtl/*.f rtl/macro/*.sv) $(SDC)
	$(PNR_SYNTH)

$(PNR_ROUTED): $(PNR_NETLIST) $(wildcard syn/*)
	$(PNR_FLOW)

pnr: $(PNR_ROUTED)
	$(PNR_SUMMARY)

equiv:
	$(EQUIV)

$(GATE_NETLIST): $(wildcard rtl/*.sv rtl/*.f rtl/macro/*.sv) $(SDC)
	$(GATE_SYNTH)

gate: $(GATE_NETLIST)
	$(call GATE_RUN,top_smoke,dv/gate/smoke.f,tb_top,+UTM_TEST=smoke)
	$(call GATE_RUN,reset_x,dv/gate/reset_x.f,tb_reset_x,)
