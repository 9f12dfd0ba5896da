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

# Run one flow step: work folder, top, parameters, target
flow = $(MAKE) -C $(ORFS) DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(BUILD)/$(1) \
	DESIGN_NAME=$(2) DESIGN_NICKNAME=$(1) VERILOG_TOP_PARAMS="$(3)" $(4)

# Time a synthesized netlist at one corner
sta = DZ_LIB_DIR=$(LIB_DIR) DZ_CORNER=$(3) DZ_TOP=$(2) DZ_SDC=$(ROOT)/syn/constraints.sdc \
	DZ_NETLIST=$(BUILD)/$(1)/results/asap7/$(1)/base/1_2_yosys.v \
	sta -no_init -no_splash -exit $(ROOT)/syn/sta.tcl > $(BUILD)/$(1)/timing_$(3).txt

# Check the figures of a run
check = python3 $(ROOT)/scripts/flow_check.py $(1) $(BUILD)/$(2) $(3) $(4)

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
	$(call check,synth,$(UNIT),$(UNIT),--setup-margin $(SETUP_MARGIN))

# One full-size slice
synth-slice:
	$(call flow,slice,dz_l2_slice,,synth)
	$(call sta,slice,dz_l2_slice,WC)
	$(call sta,slice,dz_l2_slice,BC)
	$(call check,synth,slice,dz_l2_slice,--setup-margin $(SETUP_MARGIN))

# The full-size block
synth:
	$(call flow,full,dz_top,,synth)
	$(call sta,full,dz_top,WC)
	$(call sta,full,dz_top,BC)
	$(call check,synth,full,dz_top,--setup-margin $(SETUP_MARGIN))

# The reduced build, synthesized and timed before placement
synth-pnr:
	$(call flow,pnr,dz_top,$(PNR_PARAMS),synth)
	$(call sta,pnr,dz_top,WC)
	$(call sta,pnr,dz_top,BC)
	$(call check,synth,pnr,dz_top,--setup-margin $(SETUP_MARGIN))

# The reduced build through routing, signed off at both corners
pnr:
	$(call flow,pnr,dz_top,$(PNR_PARAMS),finish)
	$(call signoff,pnr,dz_top,$(PNR_PARAMS))
	$(call check,pnr,pnr,dz_top)

# One unit through routing, for example UNIT=dz_l1_tlb PARAMS="ENTRIES 48"
pnr-unit:
	$(call flow,$(UNIT),$(UNIT),$(PARAMS),finish)
	$(call signoff,$(UNIT),$(UNIT),$(PARAMS))
	$(call check,pnr,$(UNIT),$(UNIT))
