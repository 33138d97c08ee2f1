# Saalfeld-RAIM build and check targets

export SF_ROOT := $(abspath .)
BUILD          ?= $(SF_ROOT)/build
PYTHON         ?= python3
VERILATOR      ?= verilator
JOBS           ?= $(shell nproc)

TOP_F          := $(SF_ROOT)/rtl/sf_top.f
LINT_VLT       := $(SF_ROOT)/rtl/lint/verilator.vlt

# Verilator builds go through ccache where it is installed, so a mutant copy of a bench
# recompiles only the files its changed line reaches
export OBJCACHE          ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR        ?= $(BUILD)/ccache
export CCACHE_BASEDIR    ?= $(SF_ROOT)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

.PHONY: all ci ci-units lint lint-verilator lint-slang elab test test-units test-top regs-check suite-check \
        test-long model formal coverage cover-units cover-top coverage-report beyond-design synth pnr \
        mutants mutants-draw mutants-prove clean

all: lint elab test

# What CI runs. The stages run side by side, and each prints its time and leaves its log and
# exit code in build/ci for the closing count. The unit benches and the top-level testbench are
# built once, with coverage on, and the coverage report is drawn from their runs. The top-level
# build and its runs are the longest path, so everything else runs at a lower priority. The
# mutant copies start after the unit benches, whose objects they take from ccache.
CI_DIR := $(BUILD)/ci

STAGE_lint       := lint
STAGE_elab       := elab
STAGE_formal     := formal
STAGE_test-top   := cover-top
STAGE_test-units := cover-units
STAGE_coverage   := coverage-report
STAGE_mutants    := mutants

ci:
	@rm -rf $(CI_DIR) && mkdir -p $(CI_DIR) && date +%s > $(CI_DIR)/start
	-@$(MAKE) -k -j5 --no-print-directory --output-sync=target ci-test-top ci-units ci-lint ci-elab ci-formal
	-@$(MAKE) --no-print-directory ci-coverage
	@$(PYTHON) scripts/ci_summary.py $(CI_DIR)

ci-units:
	-@nice -n 10 $(MAKE) --no-print-directory ci-test-units
	@nice -n 10 $(MAKE) --no-print-directory ci-mutants

ci-%:
	@bash -c 'TIMEFORMAT="== stage $*: %0R s, cpu %0U s user %0S s sys"; \
	  time { $(MAKE) --no-print-directory $(STAGE_$*) 2>&1 | tee $(CI_DIR)/$*.log; status=$${PIPESTATUS[0]}; }; \
	  echo $$status > $(CI_DIR)/$*.status; echo "== stage $*: exit $$status"; exit $$status'

# Lint of the shipped configuration
lint: lint-verilator lint-slang regs-check suite-check

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(LINT_VLT) -f $(TOP_F) --top-module sf_top

lint-slang:
	slang -q -Werror -Weverything -Wno-unused -Wno-implicit-conv -f $(TOP_F) --top sf_top

regs-check:
	$(PYTHON) sw/gen_regs.py --check

# The known-issue list waives exactly the test, seed and failure text of each line
suite-check:
	$(PYTHON) scripts/run_suite.py --self-check

# Yosys elaboration: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	SF_ELAB_DIR=$(BUILD)/elab TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -c scripts/elab.tcl

# Unit benches, RS vectors and top-level tests
test:
	$(PYTHON) scripts/run_suite.py --build $(BUILD) --jobs $(JOBS)

test-units:
	$(PYTHON) scripts/run_suite.py --build $(BUILD) --jobs $(JOBS) --only units

test-top:
	$(PYTHON) scripts/run_suite.py --build $(BUILD) --jobs $(JOBS) --only top

# Planted faults (deliberate test bugs), each on a copy of the RTL
mutants:
	$(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

mutants-draw:
	$(PYTHON) scripts/mutants.py draw

# Equivalence proofs of the surviving faults that have one, without running their tests
mutants-prove:
	$(PYTHON) scripts/mutants.py prove --build $(BUILD)/mutants --jobs $(JOBS)

# Line, branch and cover-point coverage over the unit benches and the top-level suite
coverage:
	$(PYTHON) scripts/run_coverage.py --build $(BUILD)/coverage --jobs $(JOBS)

# The same runs as test-units and test-top with coverage on, and the report over both
cover-units:
	$(PYTHON) scripts/run_coverage.py --build $(BUILD) --jobs $(JOBS) --only units --no-report

cover-top:
	$(PYTHON) scripts/run_coverage.py --build $(BUILD) --jobs $(JOBS) --only top --no-report

coverage-report:
	$(PYTHON) scripts/run_coverage.py --build $(BUILD) --report-only

# Outside CI
# Runs too long for CI, every line of dv/tests/long.txt on its own seeds. The top-level tests run
# side by side from one build without coverage, one core each, and the unit-bench lines (a bench
# name and its run names) run one after another beside them. Each run is sized to end within
# three hours of one core, which is also its wall-clock limit.
LONG_DIR     := $(BUILD)/long
LONG_JOBS    ?= 6
LONG_TIMEOUT ?= 10800

test-long:
	@rm -rf $(LONG_DIR)/units.txt $(LONG_DIR)/top.log $(LONG_DIR)/units.log && mkdir -p $(LONG_DIR)
	@awk '$$1 !~ /_unit$$/' dv/tests/long.txt > $(LONG_DIR)/top.txt
	@awk '$$1 ~ /_unit$$/ { for (i = 2; i <= NF; i++) print $$1, $$i }' dv/tests/long.txt > $(LONG_DIR)/units.txt
	@( while read -r bench run; do \
	     SF_TEST_TIMEOUT=$(LONG_TIMEOUT) RUN_ONLY=$$run bash dv/unit/$${bench%_unit}/run.sh $(LONG_DIR)/$$bench \
	       < /dev/null; \
	   done < $(LONG_DIR)/units.txt > $(LONG_DIR)/units.log 2>&1 ) & \
	  SF_TEST_TIMEOUT=$(LONG_TIMEOUT) SF_TEST_JOBS=$(LONG_JOBS) SF_TEST_LISTS=$(LONG_DIR)/top.txt \
	    bash dv/run_tests.sh $(LONG_DIR)/top | tee $(LONG_DIR)/top.log; \
	  wait; cat $(LONG_DIR)/units.log; \
	  awk -v expected=$$((1 + $$(wc -l < $(LONG_DIR)/units.txt))) \
	    '/^[0-9]+ passed, [0-9]+ failed$$/ { p += $$1; f += $$3; n++ } \
	     END { if (n < expected) f += expected - n; print p " passed, " f " failed"; exit f != 0 }' \
	    $(LONG_DIR)/top.log $(LONG_DIR)/units.log

model:
	MODEL_BUILD_DIR=$(BUILD)/model bash scripts/run_model.sh

formal:
	bash formal/run_formal.sh $(BUILD)/formal

# Beyond-design trials at their full count through the AXI ports. BEYOND_DEAD picks what the
# dead channel does: mixed, killed, garbage, zeros, ones, silence, stale or other.
BEYOND_DEAD   ?= mixed
BEYOND_TRIALS ?= 100000
BEYOND_LOG    := $(BUILD)/beyond/test_beyond_design.$(BEYOND_DEAD).log

beyond-design:
	SF_TEST_JOBS=1 bash dv/run_tests.sh $(BUILD)/beyond test_smoke
	$(BUILD)/beyond/obj/Vtb_top +TEST=test_beyond_design +SEED=91 +TABLES=$(BUILD)/beyond/gen \
	  +TRIALS=$(BEYOND_TRIALS) +DEAD=$(BEYOND_DEAD) +WATCHDOG=2000000000 +verilator+rand+reset+2 +verilator+seed+91 > $(BEYOND_LOG) 2>&1; \
	  grep -v "^  miss" $(BEYOND_LOG) | tail -n 5; \
	  grep -q "^TEST PASSED: test_beyond_design" $(BEYOND_LOG)

synth:
	bash syn/run_synth.sh $(BUILD)/synth

pnr:
	bash syn/run_pnr.sh $(BUILD)/pnr

clean:
	rm -rf $(BUILD)
