# Tsodilo-L1D flow configuration for ASAP7

# Pick the block with DESIGN_NAME: tsd_l1 (default) or tsd_bus_fabric
export DESIGN_NAME     ?= tsd_l1
export DESIGN_NICKNAME  = $(DESIGN_NAME)
export PLATFORM         = asap7

TSD_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# Expand a file list, nested lists included, to paths under the repository
tsd_expand = $(foreach entry,$(shell grep -v -E '^\s*(\#|$$)' $(TSD_ROOT)/$(1) | tr ' ' '@'),\
  $(if $(filter -f@%,$(entry)),$(call tsd_expand,$(patsubst -f@%,%,$(entry))),\
  $(TSD_ROOT)/$(entry)))

TSD_FILES_tsd_l1         = $(call tsd_expand,rtl/tsd_l1.f)
TSD_FILES_tsd_bus_fabric = $(TSD_ROOT)/rtl/tsd_pkg.sv $(wildcard $(TSD_ROOT)/rtl/bus/*.sv)

export VERILOG_FILES = $(TSD_FILES_$(DESIGN_NAME))
export SDC_FILE      = $(TSD_ROOT)/syn/constraints.sdc

# Macros behind the RAM wrappers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for synthesis, both corners for sign-off
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2
export TNS_END_PERCENT  = 100

# Time the reset after it is buffered
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(TSD_ROOT)/syn/reset_timing.tcl
