# Commands of the synthesis and simulation tools, included by the Makefile

EDA_TOOLS := gatesyn poppy

# Whole-design lint by synthesis
MACRO_BOXES := fakeregfile_128x64
ELAB = gatesyn lint --rules chip --no-latches \
  $(foreach box,$(MACRO_BOXES),--ours rtl/macro/$(box).sv --blackbox $(box))

# Test runner, on the simulator and Verilator
TEST_RUNNER = python3 tools/run_tests.py

# One simulator is enough to kill a mutant, and a Verilator build of each copy takes minutes
MUTANT_SIMULATOR := poppy

# Slow corner of the platform, RVT cells, macros last
PLATFORM_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(addprefix $(PLATFORM_LIBS)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(MACRO_BOXES:%=%.lib))

# The platform's own list, so the netlist suits its layout flow
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_OUT = $(BUILD)/synth

# Both slacks must be met: the FLOW-040 estimate of the layout, and the timing
# of the netlist itself, which was seen to fail where the estimate passed
SYNTH_NOTE = \[FLOW-040\]
define SYNTH
@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
@mkdir -p $(SYNTH_OUT)
gatesyn --run-record $(SYNTH_OUT)/run.json tools/synth.tcl $(TOP) $(RTL) $(SDC) $(SYNTH_OUT) \
  $(JOBS) '$(SYNTH_DONT_USE)' $(SYNTH_LIBS) > $(SYNTH_OUT)/synth.log 2>&1 \
  || { tail -n 20 $(SYNTH_OUT)/synth.log; echo "synth: failed, see $(SYNTH_OUT)/synth.log"; exit 1; }
@grep -q '$(SYNTH_NOTE)' $(SYNTH_OUT)/synth.log || { echo "synth: no estimate in the log"; exit 1; }
@grep -h '$(SYNTH_NOTE)' $(SYNTH_OUT)/synth.log | sed 's/^.*$(SYNTH_NOTE) /estimate: /' >> $(SYNTH_OUT)/summary.txt
@cat $(SYNTH_OUT)/summary.txt
@grep -q '$(SYNTH_NOTE).* is met' $(SYNTH_OUT)/synth.log \
  || { echo "synth: the clock is missed, see $(SYNTH_OUT)/estimate.txt"; exit 1; }
@awk '/^worst slack / { found = 1; if ($$3 + 0 < 0) missed = 1 } \
  END { exit !(found && !missed) }' $(SYNTH_OUT)/summary.txt \
  || { echo "synth: the clock is missed by the netlist's own timing, see $(SYNTH_OUT)/paths.txt"; exit 1; }
endef
