# Commands of the layout, equivalence and gate-level runs, included by the Makefile

# Tools of these targets, which the machine must carry
PNR_EDA_TOOLS := gatesyn laypnr eqcheck poppy yosys klayout
PNR_TOOLS_PRESENT = @test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }; \
  for tool in $(PNR_EDA_TOOLS); do \
    command -v $$tool > /dev/null || { echo "$$tool is not on PATH"; exit 1; }; \
  done

# Layout-size netlist, with the stages that guide the equivalence checker
PNR_SYNTH_OUT = $(PNR_BUILD)/synth
PNR_NETLIST = $(PNR_SYNTH_OUT)/$(TOP).v
PNR_SYNTH_OPTIONS = --top $(TOP) --same-polarity --reset rst_n --threads $(JOBS) \
  $(addprefix --lib ,$(SYNTH_LIBS)) $(foreach cells,$(SYNTH_DONT_USE),--dont-use '$(cells)')

define PNR_SYNTH
$(PNR_TOOLS_PRESENT)
rm -rf $(PNR_SYNTH_OUT) && mkdir -p $(PNR_SYNTH_OUT)
TMPDIR=/tmp gatesyn --run-record $(PNR_SYNTH_OUT)/run.json $(PNR_SYNTH_OPTIONS) $(LAYOUT_DEFINES) \
  --sdc $(SDC) --stages $(PNR_SYNTH_OUT)/stages --stat $(PNR_SYNTH_OUT)/cells.txt \
  -o $(PNR_NETLIST) -F $(RTL) > $(PNR_SYNTH_OUT)/synth.log 2>&1 \
  || { tail -n 20 $(PNR_SYNTH_OUT)/synth.log; echo "pnr: synthesis failed, see $(PNR_SYNTH_OUT)/synth.log"; exit 1; }
@grep -h '\[FLOW-040\]' $(PNR_SYNTH_OUT)/synth.log
endef

# The stock flow from that netlist, with the router standing in for OpenROAD
PNR_WORK = $(PNR_BUILD)/flow
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(TOP)/base
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(TOP)/base
PNR_LOGS = $(PNR_WORK)/logs/asap7/$(TOP)/base
PNR_ROUTED = $(PNR_RESULTS)/6_final.v
PNR_FLOW_VARIABLES = \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  DESIGN_NAME=$(TOP) \
  WORK_HOME=$(abspath $(PNR_WORK)) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
  OPENROAD_EXE=$$(command -v laypnr) \
  YOSYS_EXE=$$(command -v yosys) \
  NUM_CORES=$(JOBS)

define PNR_FLOW
rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)
cd $(PNR_WORK) && TMPDIR=/tmp MAKEFLAGS= MAKELEVEL= \
  make -f $(FLOW_HOME)/Makefile $(PNR_FLOW_VARIABLES) > flow.log 2>&1 \
  || { tail -n 30 flow.log; rm -f $(abspath $(PNR_ROUTED)); \
       echo "pnr: the layout flow failed, see $(PNR_WORK)/flow.log"; exit 1; }
endef

# Sign-off figures from the flow's reports
PNR_SUMMARY = python3 tools/pnr_report.py --top $(TOP) --reports $(PNR_REPORTS) --logs $(PNR_LOGS) \
  --synthesis $(PNR_SYNTH_OUT) --out $(PNR_BUILD)/summary.txt

# Equivalence of the routed netlist with the RTL at the layout size. The
# checker refuses inputs in its working folder, so they sit one folder below.
EQUIV_OUT = $(PNR_BUILD)/equiv
EQUIV_WALL = 3600
EQUIV_JOB = \
  echo 'input_paths:'; \
  echo '  - ["in/ref.v", "in/ref.v.boxes"]'; \
  echo '  - ["in/routed.v", "in/ref.v.boxes"]'; \
  echo 'verilog_design1_top: $(TOP)'; \
  echo 'verilog_design2_top: $(TOP)'; \
  echo 'liberty_files:'; \
  $(foreach library,$(SYNTH_LIBS),echo '  - "$(library)"';) \
  echo 'mode: replace'; \
  echo 'golden_x: free'; \
  echo 'coarse_cells: true'; \
  echo 'clock: [clk]'; \
  echo 'hints: [in/stages]'; \
  echo 'budget_wall_s: $(EQUIV_WALL)'; \
  echo 'report_json: report.json'

define EQUIV
$(PNR_TOOLS_PRESENT)
@test -f $(PNR_ROUTED) || { echo "equiv: no routed netlist, make pnr first"; exit 1; }
rm -rf $(EQUIV_OUT) && mkdir -p $(EQUIV_OUT)/in
gatesyn ref --top $(TOP) --lib $(lastword $(SYNTH_LIBS)) $(LAYOUT_DEFINES) \
  -o $(EQUIV_OUT)/in/ref.v --findings $(EQUIV_OUT)/ref_findings.txt -F $(RTL) \
  > $(EQUIV_OUT)/ref.log 2>&1 \
  || { tail -n 20 $(EQUIV_OUT)/ref.log; echo "equiv: the reference was not written"; exit 1; }
cp $(PNR_ROUTED) $(EQUIV_OUT)/in/routed.v
cp -r $(PNR_SYNTH_OUT)/stages $(EQUIV_OUT)/in/stages
{ $(EQUIV_JOB); } > $(EQUIV_OUT)/job.yaml
cd $(EQUIV_OUT) && eqcheck --config job.yaml > eqcheck.log 2>&1; code=$$?; tail -n 5 eqcheck.log; \
  case $$code in \
    0) echo "equiv: the routed netlist of $(TOP) equals its RTL";; \
    1) echo "equiv: not equivalent, see $(EQUIV_OUT)/eqcheck.log"; exit 1;; \
    2) echo "equiv: no answer within $(EQUIV_WALL) s, which is no pass"; exit 1;; \
    *) echo "equiv: the checker could not run (exit $$code), see $(EQUIV_OUT)/eqcheck.log"; exit 1;; \
  esac
endef

# Full-size netlist on the simulator with the platform's cell models, timing off
GATE_OUT = $(BUILD)/pnr-gate
GATE_NETLIST = $(GATE_OUT)/synth/$(TOP).v
GATE_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM = poppy sim -nospecify --seed 1 --threads 1

define GATE_SYNTH
$(PNR_TOOLS_PRESENT)
rm -rf $(GATE_OUT)/synth && mkdir -p $(GATE_OUT)/synth
TMPDIR=/tmp gatesyn --run-record $(GATE_OUT)/synth/run.json $(PNR_SYNTH_OPTIONS) --sdc $(SDC) \
  --stat $(GATE_OUT)/synth/cells.txt -o $(GATE_NETLIST) -F $(RTL) > $(GATE_OUT)/synth/synth.log 2>&1 \
  || { tail -n 20 $(GATE_OUT)/synth/synth.log; echo "gate: synthesis failed"; exit 1; }
endef

# One run: name, file list, top and plusargs. It passes on exit 0 with a TEST PASSED line.
define GATE_RUN
rm -rf $(GATE_OUT)/$(1) && mkdir -p $(GATE_OUT)/$(1)
$(GATE_SIM) -F $(2) --top $(3) $(GATE_NETLIST) $(GATE_CELL_MODELS) $(4) > $(GATE_OUT)/$(1)/run.log 2>&1 \
  && grep -q '^TEST PASSED' $(GATE_OUT)/$(1)/run.log && ! grep -q '^TEST FAILED' $(GATE_OUT)/$(1)/run.log \
  && echo "gate: $(1) passed" \
  || { tail -n 20 $(GATE_OUT)/$(1)/run.log; echo "gate: $(1) failed, see $(GATE_OUT)/$(1)/run.log"; exit 1; }
endef
