# Arcata-FEC build

SHELL := /bin/bash
TOP := acf_top
RTL_LIST := rtl/acf.f
BUILD_DIR := build
JOBS ?= $(shell nproc)

UNIT ?= acf_dec_lane
UNIT_LIST ?= rtl/core/acf_dec_lane.f

# Units that make synth maps on their own, once for all their instances
SYN_DIR := $(BUILD_DIR)/synth
SYN_UNITS := acf_accept_syn_mux acf_accept_fm_mux acf_accept_word_mask acf_accept_fm_port \
  acf_accept_rank acf_accept acf_frame_aligner acf_accept_group \
  acf_fm_bank acf_dec_lane acf_set_mem acf_syn_queue \
  acf_ctl acf_client_tx acf_tx_framer acf_stc_encoder acf_line_stage \
  acf_syn_gen acf_rx_deframer acf_client_rx \
  acf_iter_sched acf_lane_read_mux acf_gen_buffer acf_set_write acf_retire_scan \
  acf_out_seq acf_block_table acf_delay_line acf_out_merge acf_close_store acf_flip_map
SYN_NETLISTS := $(foreach unit,$(SYN_UNITS),$(SYN_DIR)/$(unit)/$(unit)_syn.v)
SYN_TIMING := $(foreach unit,$(SYN_UNITS),$(SYN_DIR)/$(unit)/sta.log)
SYN_PARAMS_acf_dec_lane := TAG_W=6

# Units that instantiate a small block many times keep it as a box mapped once
SYN_BOXES_acf_accept_rank := acf_accept_syn_mux acf_accept_fm_mux
SYN_BOXES_acf_accept := acf_accept_word_mask acf_accept_fm_port
SYN_BOXES_acf_flip_map := acf_fm_bank
syn_boxes = $(foreach box,$(SYN_BOXES_$(1)),$(SYN_DIR)/$(box)/$(box)_syn.v)

# Units that the top instantiates, each timed there through a model of its
# port paths. A unit with flops whose interface logic exceeds SYN_ILM_CELLS
# gets an extracted timing model instead of the netlist of that logic.
SYN_TOP_UNITS := $(filter-out $(foreach unit,$(SYN_UNITS),$(SYN_BOXES_$(unit))),$(SYN_UNITS))
SYN_MODELS := $(foreach unit,$(SYN_TOP_UNITS),$(SYN_DIR)/$(unit)/$(unit)_model.txt)
SYN_TOP_NETLIST := $(SYN_DIR)/$(TOP)/$(TOP)_syn.v
SYN_ILM_CELLS ?= 40000

# Units kept as logic models whatever their size, because an extracted timing
# model takes one timing search per input bit and the flip map has 42,633
SYN_ILM_UNITS ?= acf_flip_map
# Endpoints that the flat timing searches to list the worst register groups
SYN_FLAT_ENDPOINTS ?= 100000
SYN_ENV := UNIT_LIST=syn/acf_synth.f ACF_ASAP7_MACROS=1
RTL_FILES := $(shell grep -v '^-' $(RTL_LIST))

# Verible layout of the RTL, which make lint checks and make format applies
VERIBLE_FORMAT_FLAGS := --column_limit=100 --indentation_spaces=2 --wrap_spaces=4 \
  --port_declarations_alignment=align

# Units that make pnr takes through the OpenROAD flow, smallest first, with
# the submodules of the units over 40,000 cells in their place
PNR_DIR := $(BUILD_DIR)/pnr
PNR_UNITS := acf_chan_track acf_iter_sched acf_accept_fm_port acf_out_seq \
  acf_accept_fm_mux acf_syn_queue acf_block_table acf_align_fsm acf_accept_word_mask \
  acf_accept_syn_mux acf_ctl acf_lane_read_mux acf_chan_fifo acf_fm_bank acf_retire_scan \
  acf_scrambler acf_gcc_rx_fifo acf_dec_lane acf_gen_buffer acf_tx_framer acf_delay_line

# Give each submodule the parameters of its instance
PNR_PARAMS_acf_dec_lane := TAG_W 6
PNR_PARAMS_acf_scrambler := WORDS 2

# Spread the units whose pins need more die edge than their cells give
PNR_UTIL_acf_accept_syn_mux := 6
PNR_UTIL_acf_accept_fm_mux := 20
PNR_UTIL_acf_accept_fm_port := 20
PNR_UTIL_acf_lane_read_mux := 7
PNR_UTIL_acf_scrambler := 15
# At 10% the channel FIFO's detailed router needed 6.7 GB
PNR_UTIL_acf_chan_fifo := 20
# The retire scan has 5,154 pins since the closing store, too many for the
# die edge at 9%
PNR_UTIL_acf_retire_scan := 6

# Spread the lane, which is dense at detailed routing. At 40% the router had
# 11,331 violations at 90% of its first iteration and 7.3 GB
PNR_UTIL_acf_dec_lane := 25

# Place the RAM macros by script, because the macro placer did not finish
PNR_MACROS_acf_fm_bank := syn/pnr/macro_edge.tcl
# The macro placer left the delay line's 40 macros with channels that the
# power grid could not repair, so they are stacked by the same script
PNR_MACROS_acf_delay_line := syn/pnr/macro_edge.tcl

# Transmit and receive datapath units, which have no layout yet, smallest first
# by generic cell count. The slot selection and the transmit gearbox are the two
# parts of the transmit client adapter. The output merge, the receive client
# adapter, the aligner and the line stage run at a reduced size, because each is
# over 40,000 cells whole.
PNR_UNITS += acf_tx_gearbox acf_slot_select acf_out_merge acf_client_rx acf_frame_aligner \
  acf_line_stage acf_rx_deframer

# Correct two of the five 256-bit segments of a row pair, because the whole
# output merge has 69,385 cells
PNR_PARAMS_acf_out_merge := SEGMENTS 2

# Take one row pair a cycle, because with two the gearbox alone has 47,233 cells
PNR_PARAMS_acf_client_rx := IN_WORDS 1

# Search 128 offsets, because the search over all 1,280 has about 215,000 cells
PNR_PARAMS_acf_frame_aligner := OFFSETS 128

# Run 448 bits of the line word, because the whole line stage has 86,703 cells
PNR_PARAMS_acf_line_stage := WIDTH 448

# Spread the pin-heavy units, which need about 0.15 um of die edge a pin as the
# units above did, at an estimated 0.3 um^2 a generic cell
PNR_UTIL_acf_slot_select := 30
PNR_UTIL_acf_out_merge := 12
PNR_UTIL_acf_client_rx := 25
# The deframer holds the scrambler, whose own layout was spread to 15%
PNR_UTIL_acf_rx_deframer := 15

# Decoding core units and the row tree and column bank of the encoder and
# generator, smallest first. The units over 40,000 cells are laid out at a
# reduced size of their own parameters.
PNR_UNITS += acf_row_xor_tree_unit acf_col_acc_bank acf_fm_read acf_set_write acf_set_mem \
  acf_close_store

# Lay out the encoder's parity bank, because the banks of 606 and 640 columns
# are about 165,000 cells each
PNR_PARAMS_acf_col_acc_bank := COLUMNS 34 ZERO_UNTIL_LOADED 1

# Keep 16 bits of each 256-bit segment of the flip map's read side
PNR_PARAMS_acf_fm_read := SEG_W 16

# Keep 3 of the 7 memories, so that the decoded, forward and backward roles can
# still fall on different ones, and half the banks
PNR_PARAMS_acf_set_write := MEMS 3 BANKS 32

# Keep half the banks with 4 of their 10 words
PNR_PARAMS_acf_set_mem := BANKS 32 WORDS 4

# Keep 4 of the 16 entries
PNR_PARAMS_acf_close_store := DEPTH 4

# Spread the units whose pins stay many at the reduced size: the flip map's
# read side (2,987 pins, 2,560 of them bank outputs), the write routing (8,547)
# and the closing store (3,431, of which the 2,560 flip outputs do not shrink)
PNR_UTIL_acf_fm_read := 10
PNR_UTIL_acf_set_write := 5
PNR_UTIL_acf_close_store := 25

# Acceptance stages, laid out at 2 lanes, one lane pair, because at 16 lanes
# each is over 40,000 cells. The lane count also sets the flips and the
# flip-map rows and banks. The flip and group types keep the lane mask of all
# 16 lanes, so a reduced stage carries unused mask bits on its pins.
PNR_UNITS += acf_accept_group acf_accept_rank acf_accept

# Form the groups of 2 lanes, because the 16 lanes have 194,101 cells
PNR_PARAMS_acf_accept_group := LANE_COUNT 2

# Keep 16 of the 128 syndrome queues as well, because at 2 lanes and 128
# queues the ranking stage has 14,197 pins and the acceptance cycle 29,869
PNR_PARAMS_acf_accept_rank := LANE_COUNT 2 QUEUES 16
PNR_PARAMS_acf_accept := LANE_COUNT 2 QUEUES 16

# Spread the reduced ranking stage (4,117 pins) as the closing store, and the
# acceptance cycle (10,717 pins, 5,320 of them flip-map port outputs) as the
# write routing
PNR_UTIL_acf_accept_rank := 25
PNR_UTIL_acf_accept := 5

# Start the flow serially and without this make's flags, because its
# floorplan rules fail under -j
PNR_FLOW := MAKEFLAGS= make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk

# Run the unit given on the command line, or else the whole list
ifeq ($(origin UNIT),file)
PNR_RUN := $(PNR_UNITS)
else
PNR_RUN := $(UNIT)
endif

# Keep the unit netlists, and drop any output whose step failed
.SECONDARY: $(SYN_NETLISTS)
.DELETE_ON_ERROR:

.PHONY: all lint format test coverage cover-points durations regress elab formal formal-open formal-faults vectors mutants mutant-equiv unit-synth synth synth-flat gls pnr pnr-retime pnr-report pnr-count clean

all: lint elab test

# Lint every shipped build with Verilator and slang
lint:
	@echo "lint: verilator -Wall on $(TOP)"
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_LIST)
	@echo "lint: slang on $(TOP)"
	slang --top $(TOP) -f $(RTL_LIST) -Wextra --error-limit=0 -Werror
	@echo "lint: verible-verilog-format on every file of rtl/"
	dv/scripts/format_rtl.py check $(VERIBLE_FORMAT_FLAGS)

# Format the RTL and move the mutant, fault and exclusion lines with it
format:
	dv/scripts/format_rtl.py write $(VERIBLE_FORMAT_FLAGS)

# Run the self-checking tests from the test list
test:
	BUILD_DIR=$(BUILD_DIR)/test JOBS=$(JOBS) dv/scripts/run_tests.sh

# Merge the coverage that make test collected, check it against the limit and
# fail on a cover point or bin that no test hit
coverage:
	TEST_BUILD_DIR=$(BUILD_DIR)/test BUILD_DIR=$(BUILD_DIR)/coverage dv/scripts/run_coverage.sh

# Former name of make coverage
cover-points: coverage

# Keep the test times of the last make test, by which run_tests.sh orders the list
durations:
	dv/scripts/write_durations.sh $(BUILD_DIR)/test/logs/results.txt > $(BUILD_DIR)/durations.txt
	mv $(BUILD_DIR)/durations.txt dv/tests/durations.txt

# Run the long tests that stay outside CI
regress:
	BUILD_DIR=$(BUILD_DIR)/regress JOBS=$(JOBS) TEST_LIST=dv/tests/regress.txt TEST_TIME_LIMIT=7200 \
	  dv/scripts/run_tests.sh

# Read the whole design into Yosys and check its structure
elab:
	@mkdir -p $(BUILD_DIR)/elab
	yosys -q -l $(BUILD_DIR)/elab/yosys.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net in $(TOP)"

# Prove the queue properties with SymbiYosys
formal:
	BUILD_DIR=$(BUILD_DIR)/formal dv/scripts/run_formal.sh prove

# Run only the proofs that have not closed yet, outside CI
formal-open:
	FORMAL_OPEN=1 BUILD_DIR=$(BUILD_DIR)/formal_open dv/scripts/run_formal.sh prove

# Plant the faults of dv/formal/faults.tsv in copies and expect each proof to fail
formal-faults:
	BUILD_DIR=$(BUILD_DIR)/formal_faults dv/scripts/run_formal.sh faults

# Regenerate the galois vectors
vectors:
	python3 dv/scripts/gen_vectors.py

# Run the mutants of the units whose tests pass
mutants:
	BUILD_DIR=$(BUILD_DIR)/mutants JOBS=$(JOBS) dv/scripts/mutants.sh run

# Prove the waived mutants equivalent to the original RTL
mutant-equiv:
	BUILD_DIR=$(BUILD_DIR)/mutants dv/scripts/mutants.sh equiv

# Synthesize one unit for ASAP7 and time it before placement
unit-synth: $(call syn_boxes,$(UNIT))
	@mkdir -p $(BUILD_DIR)/syn/$(UNIT)
	UNIT=$(UNIT) UNIT_LIST=$(UNIT_LIST) UNIT_BOXES="$(call syn_boxes,$(UNIT))" \
	  yosys -q -l $(BUILD_DIR)/syn/$(UNIT)/synth.log -c syn/unit_synth.tcl
	UNIT=$(UNIT) UNIT_BOXES="$(call syn_boxes,$(UNIT))" \
	  sta -no_splash -exit syn/unit_sta.tcl | tee $(BUILD_DIR)/syn/$(UNIT)/sta.log

# Synthesize the whole design for ASAP7 with its RAM macros, time every unit
# on its own and the top over models of the units' port paths
synth: $(SYN_TIMING) $(SYN_MODELS) $(SYN_TOP_NETLIST)
	$(SYN_ENV) UNIT=$(TOP) UNIT_SYN_DIR=$(SYN_DIR)/$(TOP) UNIT_MODELS="$(SYN_MODELS)" \
	  sta -no_splash -exit syn/top_sta.tcl > $(SYN_DIR)/$(TOP)/sta.log
	syn/synth_report.py $(SYN_DIR) $(TOP) $(SYN_UNITS)

# Time the whole flat hierarchy at the top, which needs about 20.5 GB, and list
# the worst slack of each unit instance and register group
synth-flat: $(SYN_NETLISTS) $(SYN_TOP_NETLIST)
	$(SYN_ENV) UNIT_STA_GROUPS=$(SYN_FLAT_ENDPOINTS) UNIT=$(TOP) UNIT_SYN_DIR=$(SYN_DIR)/$(TOP) UNIT_BOXES="$(SYN_NETLISTS)" \
	  sta -no_splash -exit syn/unit_sta.tcl > $(SYN_DIR)/$(TOP)/sta_flat.log
	@grep -h "^unit_sta:" $(SYN_DIR)/$(TOP)/sta_flat.log
	@sed -n '/^Endpoint/,/^$$/p' $(SYN_DIR)/$(TOP)/sta_flat.log
	@slack=$$(sed -n 's/^unit_sta: $(TOP), .* worst slack \(-\?[0-9]*\) ps.*/\1/p' $(SYN_DIR)/$(TOP)/sta_flat.log); \
	if [ -z "$$slack" ]; then echo "synth-flat: no worst slack in the timing log"; exit 1; fi; \
	if [ $$slack -lt 0 ]; then echo "synth-flat: worst slack $$slack ps is negative"; exit 1; fi

# Map the top with the units as black boxes
$(SYN_TOP_NETLIST): $(SYN_NETLISTS) $(RTL_FILES) syn/acf_synth.f syn/unit_synth.tcl syn/box_buffers.py
	@mkdir -p $(@D)
	$(SYN_ENV) UNIT=$(TOP) UNIT_SYN_DIR=$(@D) UNIT_BOXES="$(SYN_NETLISTS)" \
	  yosys -q -l $(@D)/synth.log -c syn/unit_synth.tcl

# Keep the paths between a unit's ports and its first and last flops, as
# logic or, above the size limit, as a timing model
$(SYN_DIR)/%_model.txt: $(SYN_DIR)/%_syn.v syn/unit_ilm.tcl syn/unit_etm.tcl syn/sta_setup.tcl
	$(SYN_ENV) UNIT=$(*F) UNIT_SYN_DIR=$(@D) UNIT_BOXES="$(call syn_boxes,$(*F))" \
	  yosys -q -l $(@D)/ilm.log -c syn/unit_ilm.tcl
	@grep "^unit_ilm: .* cells" $(@D)/ilm.log
	@read flops kept < <(sed -n 's/^unit_ilm: [^,]*, [0-9]* cells, \([0-9]*\) flops .* \([0-9]*\) kept with .*/\1 \2/p' $(@D)/ilm.log); \
	if [ -z "$$kept" ]; then echo "unit_ilm: no model size in $(@D)/ilm.log"; exit 1; fi; \
	if [ $$flops -eq 0 ] || [ $$kept -le $(SYN_ILM_CELLS) ] || [ -n "$(filter $(*F),$(SYN_ILM_UNITS))" ]; then \
	  echo $(@D)/$(*F)_ilm.v > $@; \
	else \
	  echo "unit_etm: $(*F) keeps $$kept cells, writing a timing model"; \
	  $(SYN_ENV) UNIT=$(*F) UNIT_SYN_DIR=$(@D) UNIT_BOXES="$(call syn_boxes,$(*F))" \
	    sta -no_splash -exit syn/unit_etm.tcl > $(@D)/etm.log && \
	  grep -q "^unit_etm: wrote" $(@D)/etm.log && echo $(@D)/$(*F)_etm.lib > $@; \
	fi
	@echo "unit_model: $(*F) through $$(cat $@)"

# Synthesize one unit of make synth
$(SYN_DIR)/%_syn.v: $(RTL_FILES) syn/acf_synth.f syn/unit_synth.tcl syn/box_buffers.py
	@mkdir -p $(@D)
	$(SYN_ENV) UNIT=$(*F) UNIT_SYN_DIR=$(@D) UNIT_PARAMS="$(SYN_PARAMS_$(*F))" \
	  UNIT_BOXES="$(call syn_boxes,$(*F))" yosys -q -l $(@D)/synth.log -c syn/unit_synth.tcl

$(SYN_DIR)/acf_accept_rank/acf_accept_rank_syn.v: $(call syn_boxes,acf_accept_rank)
$(SYN_DIR)/acf_accept/acf_accept_syn.v: $(call syn_boxes,acf_accept)
$(SYN_DIR)/acf_flip_map/acf_flip_map_syn.v: $(call syn_boxes,acf_flip_map)

# Time one unit on its own
.SECONDEXPANSION:
$(SYN_DIR)/%/sta.log: $(SYN_DIR)/%/$$*_syn.v syn/unit_sta.tcl syn/sta_setup.tcl
	$(SYN_ENV) UNIT=$* UNIT_SYN_DIR=$(@D) UNIT_BOXES="$(call syn_boxes,$*)" \
	  sta -no_splash -exit syn/unit_sta.tcl > $@
	@grep "^unit_sta:" $@

# Check unit netlists for X out of reset in Icarus, and run a top-level test in
# Verilator with the netlists of GLS_TOP_UNITS in the RTL top at once, outside
# CI. The units over 30,000 cells go into the top one at a time
# (GLS_STEPS=each GLS_EACH_UNITS=...), because with several of them the
# top-level testbench did not finish building here.
GLS_TOP_UNITS ?= acf_ctl acf_iter_sched acf_out_seq acf_block_table acf_retire_scan \
  acf_lane_read_mux acf_syn_queue acf_gen_buffer
GLS_UNITS ?= $(GLS_TOP_UNITS) acf_tx_framer acf_client_rx acf_rx_deframer acf_client_tx \
  acf_line_stage acf_fm_bank acf_delay_line
GLS_STEPS ?= x top
GLS_EACH_UNITS ?=
# Repeated netlists, each compiled once into a library for all its instances
GLS_HIER ?= acf_dec_lane acf_set_mem acf_fm_bank
# Planted fault: a sed script applied to a scratch copy of one unit's netlist,
# which must then fail the top-level test
GLS_FAULT_UNIT ?= acf_iter_sched
GLS_FAULT_FILE ?= dv/tests/cases/gls_fault_iter_sched.sed
GLS_PARAMS := $(foreach unit,$(SYN_UNITS),$(addprefix $(unit):,$(SYN_PARAMS_$(unit))))
gls: $(foreach unit,$(GLS_UNITS) $(GLS_EACH_UNITS),$(SYN_DIR)/$(unit)/$(unit)_syn.v)
	BUILD_DIR=$(BUILD_DIR)/gls SYN_DIR=$(SYN_DIR) GLS_UNITS="$(GLS_UNITS)" \
	  GLS_TOP_UNITS="$(GLS_TOP_UNITS)" GLS_STEPS="$(GLS_STEPS)" GLS_EACH_UNITS="$(GLS_EACH_UNITS)" \
	  GLS_HIER="$(GLS_HIER)" GLS_PARAMS="$(GLS_PARAMS)" GLS_FAULT_UNIT="$(GLS_FAULT_UNIT)" \
	  GLS_FAULT_FILE="$(GLS_FAULT_FILE)" JOBS=$(JOBS) dv/scripts/run_gls.sh

# Place and route units with the OpenROAD flow, each in its own folder.
# PNR_INPUT_MAX (ps) raises the input budget of the SDC, and PNR_LINK_SHIFT (ps)
# takes that much from the unit at each port of syn/pnr/links.tcl, for a run
# that must fail.
pnr: $(addprefix pnr-,$(PNR_RUN))
	dv/scripts/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_RUN))

pnr-%:
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr: $* in $(PNR_DIR)/$*"
	@echo "$(PNR_PARAMS_$*)" > $(PNR_DIR)/$*/params.txt
	@rm -f $(PNR_DIR)/$*/rtl_commit.txt
	@{ git log -1 --format=%h -- rtl; git diff --quiet HEAD -- rtl || echo modified; } \
	  > $(PNR_DIR)/$*/rtl_commit.run
	TMPDIR=/tmp $(PNR_FLOW) UNIT=$* UNIT_PARAMS="$(PNR_PARAMS_$*)" \
	  $(if $(PNR_UTIL_$*),CORE_UTILIZATION=$(PNR_UTIL_$*)) \
	  $(if $(PNR_MACROS_$*),MACRO_PLACEMENT_TCL=$(CURDIR)/$(PNR_MACROS_$*)) \
	  $(if $(PNR_INPUT_MAX),ACF_INPUT_MAX=$(PNR_INPUT_MAX)) \
	  $(if $(PNR_LINK_SHIFT),ACF_LINK_SHIFT=$(PNR_LINK_SHIFT)) \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* finish > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/flow.log; exit 1; }
	@mv $(PNR_DIR)/$*/rtl_commit.run $(PNR_DIR)/$*/rtl_commit.txt
	@echo "pnr: $* done"

# Time a routed unit again in a copy of its folder, with the constraints of
# now and PNR_INPUT_MAX or PNR_LINK_SHIFT if given, and read its reports
pnr-retime:
	@rm -rf $(PNR_DIR)_retime/$(UNIT) && mkdir -p $(PNR_DIR)_retime
	cp -r $(PNR_DIR)/$(UNIT) $(PNR_DIR)_retime/$(UNIT)
	TMPDIR=/tmp $(PNR_FLOW) UNIT=$(UNIT) UNIT_PARAMS="$(PNR_PARAMS_$(UNIT))" \
	  $(if $(PNR_INPUT_MAX),ACF_INPUT_MAX=$(PNR_INPUT_MAX)) \
	  $(if $(PNR_LINK_SHIFT),ACF_LINK_SHIFT=$(PNR_LINK_SHIFT)) \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR)_retime/$(UNIT) RUN_SCRIPT=$(CURDIR)/syn/pnr/retime.tcl run \
	  > $(PNR_DIR)_retime/$(UNIT)/retime.log 2>&1 || { tail -20 $(PNR_DIR)_retime/$(UNIT)/retime.log; exit 1; }
	dv/scripts/pnr_report.py $(PNR_DIR)_retime/$(UNIT)

# Read the layout reports of every unit that make pnr ran
pnr-report:
	dv/scripts/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_RUN))

# Count the generic gates of one unit at the parameters of its layout, which
# is the measure of the 40,000-cell limit, because the flow maps without ABC
PNR_COUNT_DIR := $(BUILD_DIR)/pnr_count/$(UNIT)
pnr-count:
	@mkdir -p $(PNR_COUNT_DIR) && rm -f $(PNR_COUNT_DIR)/count.txt
	@set -- $(PNR_PARAMS_$(UNIT)); params=; \
	while [ $$# -ge 2 ]; do params="$$params -G $$1=$$2"; shift 2; done; \
	echo "pnr-count: $(UNIT)$$params"; \
	yosys -q -l $(PNR_COUNT_DIR)/count.log -p "read_slang -f $(RTL_LIST) $(wildcard syn/$(UNIT).sv) \
	  --top $(UNIT) --unroll-limit=2000000 $$params; synth -top $(UNIT); \
	  tee -q -o $(PNR_COUNT_DIR)/count.txt stat"
	@cells=$$(awk '$$2 == "cells" {count = $$1} END {print count}' $(PNR_COUNT_DIR)/count.txt); \
	pins=$$(awk '$$1 == "===" {top = ($$2 == "$(UNIT)")} top && $$2 == "port" && $$3 == "bits" {print $$1}' \
	  $(PNR_COUNT_DIR)/count.txt); \
	if [ -z "$$cells" ] || [ -z "$$pins" ]; then \
	  echo "pnr-count: no cell or pin count in $(PNR_COUNT_DIR)/count.txt"; exit 1; fi; \
	echo "pnr-count: $(UNIT) has $$cells generic cells and $$pins pins"

clean:
	rm -rf $(BUILD_DIR)
