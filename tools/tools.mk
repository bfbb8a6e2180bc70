# Commands of the simulator, synthesis, the router and the equivalence
# checker. Everything outside tools/ reaches them through these variables.

PYTHON ?= python3

# simulation, one test per call; the runner fills in the braces
SIM ?= poppy
# threads per simulation; the runner starts one simulation per core
SIM_THREADS ?= 2
SIM_TEST = $(SIM) sim -f {filelist} --top {top} --seed {seed} --threads $(SIM_THREADS) {extra} {plusargs}
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}
# a simulator log line that marks a compile or elaboration error
SIM_BUILD_ERROR = ^[^ :]+(:[0-9]+)?: error:
TEST_RUNNER = $(PYTHON) tools/run_tests.py --sim '$(SIM_TEST)' --random-init '$(SIM_RANDOM_INIT)'

# elaboration lint by synthesis: $(call ELAB_LINT,top,filelist)
SYNTH ?= gatesyn
ELAB_RULES ?= --rules chip --no-latches
ELAB_LINT = $(SYNTH) lint --top $(1) $(ELAB_RULES) $(foreach macro,$(MACROS),--blackbox $(macro)) -f $(2)
ELAB_CHECK = $(PYTHON) tools/elab_check.py

# place and route, equivalence
ROUTER ?= laypnr
EQUIV ?= eqcheck

TOOL_VERSIONS = $(SIM) --version; $(SYNTH) --version; $(ROUTER) -version; $(EQUIV) --version

# synthesis of the units, layout of one unit
# The router gives the virtual clock of the port delays the arrival of the
# clock at the registers, as syn/lug.sdc expects. Its flow variable for this
# left the latency at zero here, so a hook sets it after the floorplan and
# again before the final timing.
ALIGN_HOOK = $(CURDIR)/tools/align_clocks.tcl
LAYOUT_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  POST_FLOORPLAN_TCL=$(ALIGN_HOOK) PRE_FINAL_REPORT_TCL=$(ALIGN_HOOK)
SYNTH_BUILD ?= large
SYNTH_TOPS ?=
SYNTH_THREADS ?= 2
PNR_UNIT ?= lug_cc
PNR_BUILD ?= small
SYNTH_SCRIPT = $(SYNTH) tools/synth.tcl
SYNTH_RUN = $(PYTHON) tools/synth.py --synth '$(SYNTH_SCRIPT)' --flow '$(LAYOUT_FLOW)' --threads $(SYNTH_THREADS)
SYNTH_UNITS = $(SYNTH_RUN) --build $(SYNTH_BUILD) --out $(OUT)/synth units $(if $(SYNTH_TOPS),--tops '$(SYNTH_TOPS)')

# layout of one or more units, PNR_UNITS=all for every unit of the list, then
# the report checker over all of them
PNR_LIST ?= syn/pnr_units.txt
PNR_UNITS ?= $(PNR_UNIT)
PNR_JOBS ?= 1
PNR_TOPS = $(if $(filter all,$(PNR_UNITS)),$(shell sed 's/#.*//' $(PNR_LIST)),$(PNR_UNITS))
PNR_CHECK = $(PYTHON) syn/check_pnr.py --out $(OUT)/synth/pnr $(PNR_TOPS)
PNR_RUN = $(SYNTH_RUN) --build $(PNR_BUILD) --out $(OUT)/synth/pnr pnr --units '$(PNR_TOPS)' \
  --jobs $(PNR_JOBS) --router '$(shell command -v $(ROUTER))' --equiv '$(EQUIV)'; \
  status=$$?; $(PNR_CHECK) || status=1; exit $$status

# gate-level run of one unit test on a unit's netlist, from X
# The netlist is that of make synth unless GATESIM_NETLIST names another one,
# such as the routed 6_final.v of make pnr.
GATESIM_UNIT ?= $(PNR_UNIT)
GATESIM_BUILD ?= $(PNR_BUILD)
GATESIM_TEST ?= cc_random_small
GATESIM_NETLIST ?= $(OUT)/synth/$(GATESIM_BUILD)/$(GATESIM_UNIT)/$(GATESIM_UNIT).v
GATESIM_CELLS ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATESIM_SIM = $(SIM) sim -f {filelist} --top {top} --seed {seed} -nospecify --threads 1 {extra} {plusargs}
GATESIM_RUN = $(PYTHON) tools/gatesim.py --sim '$(GATESIM_SIM)' --unit $(GATESIM_UNIT) \
  --build $(GATESIM_BUILD) --test $(GATESIM_TEST) --netlist $(GATESIM_NETLIST) \
  --cells '$(GATESIM_CELLS)' --out $(OUT)/gatesim
