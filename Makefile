# Lint, tests and elaboration for both builds. The tool commands come from
# tools/tools.mk, see tools/README.rst.

include tools/tools.mk

BUILDS ?= large small
LINT_TOPS ?= lug_top
ELAB_TOPS ?= $(LINT_TOPS)
JOBS ?= $(shell nproc)
TEST_LISTS ?= $(sort $(shell find dv -name tests.txt))
TESTS ?=
# a wall-clock limit per test against a stuck simulator; hangs are caught by
# the testbench cycle watchdogs, and the long top-level tests need minutes
TEST_TIMEOUT ?= 1800
OUT ?= build

MACROS := $(sort $(basename $(notdir $(wildcard rtl/macros/*.sv))))

VERILATOR ?= verilator
VERILATOR_LINT = $(VERILATOR) --lint-only -Wall $(wildcard rtl/lint.vlt)
SLANG ?= slang
SLANG_LINT = $(SLANG) -Werror --quiet

.PHONY: all lint test perf elab model coverage formal mutants synth pnr gatesim versions clean

all: lint test elab

lint:
	@mkdir -p $(OUT)/lint
	@status=0; \
	for build in $(BUILDS); do \
	  for top in $(LINT_TOPS); do \
	    log=$(OUT)/lint/$${build}_$${top}; \
	    if $(VERILATOR_LINT) -f rtl/lug_$${build}.f --top-module $$top > $$log.verilator.log 2>&1; then \
	      echo "lint PASS verilator $$build $$top"; \
	    else \
	      echo "lint FAIL verilator $$build $$top ($$log.verilator.log)"; sed -n '1,40p' $$log.verilator.log; status=1; \
	    fi; \
	    if $(SLANG_LINT) -f rtl/lug_$${build}.f --top $$top > $$log.slang.log 2>&1; then \
	      echo "lint PASS slang $$build $$top"; \
	    else \
	      echo "lint FAIL slang $$build $$top ($$log.slang.log)"; sed -n '1,40p' $$log.slang.log; status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status

test:
	@mkdir -p $(OUT)/test
	$(TEST_RUNNER) --out $(OUT)/test --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  $(if $(TESTS),--filter '$(TESTS)') $(TEST_LISTS)

# throughput tests on further seeds, outside CI; the list is not named tests.txt, so make
# test leaves it out
PERF_LISTS ?= dv/top/perf.txt

perf:
	@mkdir -p $(OUT)/perf
	$(TEST_RUNNER) --out $(OUT)/perf --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	  $(if $(TESTS),--filter '$(TESTS)') $(PERF_LISTS)

elab:
	@mkdir -p $(OUT)/elab
	@status=0; \
	for build in $(BUILDS); do \
	  for top in $(ELAB_TOPS); do \
	    $(ELAB_CHECK) --log $(OUT)/elab/$${build}_$${top}.log -- \
	      $(call ELAB_LINT,$$top,rtl/lug_$${build}.f) || status=1; \
	  done; \
	done; \
	exit $$status

model:
	@if [ -f model/run.sh ]; then bash model/run.sh; \
	else echo "model: model/run.sh is missing"; exit 1; fi

synth:
	@mkdir -p $(OUT)/synth
	$(SYNTH_UNITS)

pnr:
	@mkdir -p $(OUT)/synth/pnr
	$(PNR_RUN)

gatesim:
	@mkdir -p $(OUT)/gatesim
	$(GATESIM_RUN)

MUTANT_TIMEOUT ?= $(TEST_TIMEOUT)

mutants:
	@mkdir -p $(OUT)/mutants
	$(PYTHON) dv/mutants/run.py --sim '$(SIM_TEST)' --random-init '$(SIM_RANDOM_INIT)' \
	  --build-error '$(SIM_BUILD_ERROR)' --out $(OUT)/mutants --jobs $(JOBS) \
	  --timeout $(MUTANT_TIMEOUT)

# coverage selection: the unit lines of the design's units, then top-level
# lines that reach every plan cover point and the cheapest by lines and
# branches added; the independent and infrastructure testbenches are left out
COVERAGE_TESTS ?= ^((cc|common|ctrl|deliver|feedback|txdp|rx|sched|tracker|work)_.*|path_(?!ind_).*|$\
  top_(smoke|trimmed_retransmit|placement_error|lost_last_sack|dead_peer|$\
  retry_limit_7|remote_access|malformed_wqe|payload_read_error|local_write_error|cq_overflow|$\
  resource_retry|plane_down_[01]|plane_down_2_large|plane_failover|plane_denied|rtx_pin_race|$\
  psn_wrap|credits_zero_inflight|ecn_window|dscp_classes|endpoint_ops|cc_pacing|reset_alone_a|$\
  counter_load|cq_missing|cq_out_of_range))$$
COVERAGE_SKIP ?= ^top_(stress|throughput|lossy|random_init)
COVERAGE_OPT ?= -O0
COVERAGE_TIMEOUT ?= $(TEST_TIMEOUT)

coverage:
	@mkdir -p $(OUT)/coverage
	$(PYTHON) dv/coverage/run_coverage.py --out $(OUT)/coverage --jobs $(JOBS) --optimize='$(COVERAGE_OPT)' \
	  --timeout $(COVERAGE_TIMEOUT) --select '$(COVERAGE_TESTS)' --skip '$(COVERAGE_SKIP)' --verilator $(VERILATOR) \
	  $(foreach build,$(BUILDS),--rtl-list rtl/lug_$(build).f) $(TEST_LISTS)

FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 600

formal:
	@mkdir -p $(OUT)/formal
	$(PYTHON) dv/formal/run.py --out $(OUT)/formal --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)

versions:
	@$(TOOL_VERSIONS); $(VERILATOR) --version; $(SLANG) --version

clean:
	rm -rf $(OUT)/lint $(OUT)/test $(OUT)/elab
