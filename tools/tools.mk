# Commands of the simulator, synthesis, the router and the equivalence
# checker. Everything outside tools/ reaches them through these variables.

PYTHON ?= python3

# simulation, one test per call; the runner fills in the braces
SIM ?= poppy
SIM_TEST = $(SIM) sim -f {filelist} --top {top} --seed {seed} {plusargs}
TEST_RUNNER = $(PYTHON) tools/run_tests.py --sim '$(SIM_TEST)'

# elaboration lint by synthesis: $(call ELAB_LINT,top,filelist)
SYNTH ?= gatesyn
ELAB_RULES ?= --rules chip --no-latches
ELAB_LINT = $(SYNTH) lint --top $(1) $(ELAB_RULES) $(foreach macro,$(MACROS),--blackbox $(macro)) -f $(2)
ELAB_CHECK = $(PYTHON) tools/elab_check.py

# place and route, equivalence
ROUTER ?= laypnr
EQUIV ?= eqcheck

TOOL_VERSIONS = $(SIM) --version; $(SYNTH) --version; $(ROUTER) -version; $(EQUIV) --version
