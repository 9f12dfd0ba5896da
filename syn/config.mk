# Desenzano-TLB, OpenROAD flow configuration for ASAP7

DZ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design and sizes, chosen by syn/Makefile
export PLATFORM = asap7
export DESIGN_NAME ?= dz_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export VERILOG_TOP_PARAMS ?=

# Sources: the RTL lines of the top-level file list
export VERILOG_FILES = $(addprefix $(DZ_ROOT)/,$(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(DZ_ROOT)/rtl/dz_top.f))
export VERILOG_INCLUDE_DIRS = $(DZ_ROOT)/rtl/include
export SDC_FILE = $(DZ_ROOT)/syn/constraints.sdc

# Synthesis through slang, without the platform adder map. Resource sharing is
# skipped, because its SAT search ran past ten minutes on one slice.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -noshare
export ADDER_MAP_FILE =

# Keep the unit hierarchy and merge identical copies of a unit before mapping,
# because mapping the flattened block maps every core's and slice's logic again.
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_CANONICALIZE_TCL = $(DZ_ROOT)/syn/dedupe.tcl

# Map the kept modules with ABC in parallel, three processes at a time
export SYNTH_SCRIPT = $(DZ_ROOT)/syn/synth.tcl
export DZ_SYNTH_JOBS ?= 3

# Keep every module rather than only those above a size, because the size
# estimate has no cost for the RAM macros and stops.
export SYNTH_MINIMUM_KEEP_SIZE =

# Slow corner for setup, both corners signed off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Allow the request network's ingress entries in flip-flops. Each slice's ingress
# holds one payload per port and queue position, all visible to the age matrix in
# the same cycle, so they are registers by design. Yosys infers them as one
# memory of 8,128 bits at eight cores, above the flow's default guard of 4,096
# bits that keeps RAMs out of flip-flops.
export SYNTH_MEMORY_MAX_BITS = 8192

# L2 way macros, a 256x128 and a 256x34 side by side in each way
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
	$(PLATFORM_DIR)/lef/fakeram7_256x34.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeram7_256x34.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
