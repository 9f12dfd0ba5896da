# Desenzano-TLB synthesis and layout

ORFS ?= /opt/orfs/flow
ROOT := $(abspath ..)
BUILD := $(ROOT)/build/syn
LIB_DIR := $(ORFS)/platforms/asap7/lib/NLDM
export TMPDIR := /tmp
SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

# Reduced two-core, two-slice build for layout: the parameters of its file list
PNR_PARAMS := $(shell sed -n 's/^-G\([A-Z_0-9]*\)=\(.*\)$$/\1 \2/p' $(ROOT)/rtl/builds/pnr.f)

# OpenROAD threads of one run
OPENROAD_THREADS ?= 3

# Run one flow step: work folder, top, parameters, target. The flow's own make runs
# serially and stops at an error, whatever the jobs of the make that calls it.
flow = $(MAKE) -j1 -S -C $(ORFS) DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(BUILD)/$(1) \
	DESIGN_NAME=$(2) DESIGN_NICKNAME=$(1) VERILOG_TOP_PARAMS="$(3)" NUM_CORES=$(OPENROAD_THREADS) $(4)

# Time a synthesized netlist at one corner
sta = DZ_LIB_DIR=$(LIB_DIR) DZ_CORNER=$(3) DZ_TOP=$(2) DZ_SDC=$(ROOT)/syn/constraints.sdc \
	DZ_NETLIST=$(BUILD)/$(1)/results/asap7/$(1)/base/1_2_yosys.v \
	sta -no_init -no_splash -exit $(ROOT)/syn/sta.tcl > $(BUILD)/$(1)/timing_$(3).txt

# Check the figures of a run: mode, work folder, top, options
check = python3 $(ROOT)/scripts/flow_check.py $(1) $(4) $(BUILD)/$(2):$(3)

# Sign off a routed run at every corner
signoff = $(call flow,$(1),$(2),$(3),run RUN_SCRIPT=$(ROOT)/syn/signoff.tcl RUN_LOG_NAME_STEM=signoff) \
	> $(BUILD)/$(1)/signoff.log

# Least pre-placement setup slack at the slow corner, in ps
SETUP_MARGIN := 300

.PHONY: synth-unit synth-slice synth synth-pnr pnr pnr-unit

# One unit alone, for example UNIT=dz_sweep
synth-unit:
	$(call flow,$(UNIT),$(UNIT),$(PARAMS),synth)
	$(call sta,$(UNIT),$(UNIT),WC)
	$(call sta,$(UNIT),$(UNIT),BC)
	python3 $(ROOT)/syn/unit_paths.py $(BUILD)/$(UNIT) | tee $(BUILD)/$(UNIT)/unit_paths.txt
	$(call check,synth,$(UNIT),$(UNIT),--setup-margin $(SETUP_MARGIN))

# One full-size slice
synth-slice:
	$(call flow,slice,dz_l2_slice,,synth)
	$(call sta,slice,dz_l2_slice,WC)
	$(call sta,slice,dz_l2_slice,BC)
	python3 $(ROOT)/syn/unit_paths.py $(BUILD)/slice | tee $(BUILD)/slice/unit_paths.txt
	$(call check,synth,slice,dz_l2_slice,--setup-margin $(SETUP_MARGIN))

# The full-size block
synth:
	$(call flow,full,dz_top,,synth)
	$(call sta,full,dz_top,WC)
	$(call sta,full,dz_top,BC)
	python3 $(ROOT)/syn/unit_paths.py $(BUILD)/full | tee $(BUILD)/full/unit_paths.txt
	$(call check,synth,full,dz_top,--setup-margin $(SETUP_MARGIN))

# The reduced build, synthesized and timed before placement
synth-pnr:
	$(call flow,pnr,dz_top,$(PNR_PARAMS),synth)
	$(call sta,pnr,dz_top,WC)
	$(call sta,pnr,dz_top,BC)
	python3 $(ROOT)/syn/unit_paths.py $(BUILD)/pnr | tee $(BUILD)/pnr/unit_paths.txt
	$(call check,synth,pnr,dz_top,--setup-margin $(SETUP_MARGIN))

# Units of the reduced build that make pnr takes through layout one at a time, because the
# build as a whole is far above the size one layout run handles. The walker unit holds its
# walk caches, and the fence tree holds its hubs and the shootdown sequencer.
PNR_MODULES := dz_l2_pipe dz_walker dz_req_net dz_l1_tlb dz_mshr dz_fence_tree dz_mem_port \
	dz_ctrl dz_sweep
# Layout runs at once, each with one OpenROAD thread
PNR_JOBS ?= 3
UNITS_FILE := $(BUILD)/pnr_units.mk

# Every unit through routing, then one check over all of their reports
pnr:
	mkdir -p $(BUILD)
	cd $(ROOT) && python3 syn/unit_params.py rtl/builds/pnr.f $(PNR_MODULES) > $(UNITS_FILE)
	$(MAKE) -k -j$(PNR_JOBS) INCLUDE_UNITS=1 OPENROAD_THREADS=1 DZ_SYNTH_JOBS=1 pnr-units || true
	$(MAKE) pnr-check

ifdef INCLUDE_UNITS
include $(UNITS_FILE)
endif

.PHONY: pnr-units pnr-check pnr-check-units
pnr-units: $(addprefix pnr-unit-,$(PNR_UNITS))

# Check every unit of the list, so that a unit not run or not finished fails the check
pnr-check:
	mkdir -p $(BUILD)
	cd $(ROOT) && python3 syn/unit_params.py rtl/builds/pnr.f $(PNR_MODULES) > $(UNITS_FILE)
	$(MAKE) INCLUDE_UNITS=1 pnr-check-units

pnr-check-units:
	python3 $(ROOT)/scripts/flow_check.py pnr --table $(BUILD)/pnr_figures.txt \
	  $(foreach unit,$(PNR_UNITS),$(BUILD)/$(unit):$($(unit)_MODULE))

# Lay out one unit from a clean folder and sign it off, keeping the flow's output, the run
# time and the exit status for the check: folder, top, parameters
layout = rm -rf $(BUILD)/$(1) && mkdir -p $(BUILD)/$(1) && \
	start=$$(date +%s); \
	status=0; \
	$(call flow,$(1),$(2),$(3),finish) > $(BUILD)/$(1)/flow.log 2>&1 || status=1; \
	$(call signoff,$(1),$(2),$(3)) || status=1; \
	printf 'elapsed %d\nstatus %d\n' $$(( $$(date +%s) - start )) $$status > $(BUILD)/$(1)/elapsed.txt; \
	echo "pnr: $(1) finished with status $$status in $$(( ($$(date +%s) - start) / 60 )) minutes"; \
	exit $$status

# One unit of the unit list through routing and sign-off, timed
pnr-unit-%:
	@echo "pnr: $* ($($*_MODULE) $($*_PARAMS)) started"
	$(call layout,$*,$($*_MODULE),$($*_PARAMS))

# One unit through routing, for example UNIT=dz_l1_tlb PARAMS="ENTRIES 48"
pnr-unit:
	$(call layout,$(UNIT),$(UNIT),$(PARAMS)) || true
	$(call check,pnr,$(UNIT),$(UNIT))
