# Arcata-FEC build

SHELL := /bin/bash
TOP := acf_top
RTL_LIST := rtl/acf.f
BUILD_DIR := build
JOBS ?= $(shell nproc)

UNIT ?= acf_dec_lane
UNIT_LIST ?= rtl/core/acf_dec_lane.f

.PHONY: all lint test elab vectors mutants unit-synth clean

all: lint elab test

# Lint every shipped build with Verilator and slang
lint:
	@echo "lint: verilator -Wall on $(TOP)"
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_LIST)
	@echo "lint: slang on $(TOP)"
	slang --top $(TOP) -f $(RTL_LIST) -Wextra --error-limit=0 -Werror

# Run the self-checking tests from the test list
test:
	BUILD_DIR=$(BUILD_DIR)/test JOBS=$(JOBS) dv/scripts/run_tests.sh

# Read the whole design into Yosys and check its structure
elab:
	@mkdir -p $(BUILD_DIR)/elab
	yosys -q -l $(BUILD_DIR)/elab/yosys.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net in $(TOP)"

# Regenerate the galois vectors
vectors:
	python3 dv/scripts/gen_vectors.py

# Run the mutants of the units whose tests pass
mutants:
	BUILD_DIR=$(BUILD_DIR)/mutants JOBS=$(JOBS) dv/scripts/mutants.sh run

# Synthesize one unit for ASAP7 and time it before placement
unit-synth:
	@mkdir -p $(BUILD_DIR)/syn/$(UNIT)
	UNIT=$(UNIT) UNIT_LIST=$(UNIT_LIST) yosys -q -l $(BUILD_DIR)/syn/$(UNIT)/synth.log -c syn/unit_synth.tcl
	UNIT=$(UNIT) sta -no_splash -exit syn/unit_sta.tcl | tee $(BUILD_DIR)/syn/$(UNIT)/sta.log

clean:
	rm -rf $(BUILD_DIR)
