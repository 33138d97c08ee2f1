# Saalfeld-RAIM build and check targets

export SF_ROOT := $(abspath .)
BUILD          ?= $(SF_ROOT)/build
PYTHON         ?= python3
VERILATOR      ?= verilator
JOBS           ?= $(shell nproc)

TOP_F          := $(SF_ROOT)/rtl/sf_top.f
LINT_VLT       := $(SF_ROOT)/rtl/lint/verilator.vlt

.PHONY: all ci lint lint-verilator lint-slang elab test test-units test-top regs-check \
        model formal beyond-design synth pnr mutants mutants-draw clean

all: lint elab test

# What CI runs
ci: lint elab test mutants

# Lint of the shipped configuration
lint: lint-verilator lint-slang regs-check

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(LINT_VLT) -f $(TOP_F) --top-module sf_top

lint-slang:
	slang -q -Werror -Weverything -Wno-unused -Wno-implicit-conv -f $(TOP_F) --top sf_top

regs-check:
	$(PYTHON) sw/gen_regs.py --check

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

# Outside CI
model:
	MODEL_BUILD_DIR=$(BUILD)/model bash scripts/run_model.sh

formal:
	bash formal/run_formal.sh $(BUILD)/formal

# Beyond-design trials at their full count through the AXI ports
beyond-design:
	SF_TEST_JOBS=1 bash dv/run_tests.sh $(BUILD)/beyond test_smoke
	$(BUILD)/beyond/obj/Vtb_top +TEST=test_beyond_design +SEED=91 +TABLES=$(BUILD)/beyond/gen +TRIALS=100000 \
	  +verilator+rand+reset+2 +verilator+seed+91 > $(BUILD)/beyond/test_beyond_design.full.log 2>&1; \
	  grep -v "^  miss" $(BUILD)/beyond/test_beyond_design.full.log | tail -n 5; \
	  grep -q "^TEST PASSED: test_beyond_design" $(BUILD)/beyond/test_beyond_design.full.log

synth:
	bash syn/run_synth.sh $(BUILD)/synth

pnr:
	bash syn/run_pnr.sh $(BUILD)/pnr

clean:
	rm -rf $(BUILD)
