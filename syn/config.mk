# Tsodilo-L1D flow configuration for ASAP7

# Pick the block with DESIGN_NAME: tsd_l1 (default), tsd_bus_fabric, tsd_l2_bank, tsd_l2_mem,
# tsd_mem_port, tsd_apb_regs, or one unit of the L1 or the L2 bank
export DESIGN_NAME     ?= tsd_l1
export DESIGN_NICKNAME  = $(DESIGN_NAME)
export PLATFORM         = asap7

TSD_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# Expand a file list, nested lists included, to paths under the repository
tsd_expand = $(if $(1),$(foreach entry,$(shell grep -v -E '^\s*(\#|$$)' $(TSD_ROOT)/$(1) | tr ' ' '@'),\
  $(if $(filter -f@%,$(entry)),$(call tsd_expand,$(patsubst -f@%,%,$(entry))),\
  $(TSD_ROOT)/$(entry))))

TSD_FILES_tsd_l1         = $(call tsd_expand,rtl/tsd_l1.f)
TSD_FILES_tsd_bus_fabric = $(TSD_ROOT)/rtl/tsd_pkg.sv $(wildcard $(TSD_ROOT)/rtl/bus/*.sv)
TSD_FILES_tsd_l2_bank    = $(call tsd_expand,rtl/tsd_l2_bank.f)
TSD_FILES_tsd_mem_port   = $(addprefix $(TSD_ROOT)/rtl/,tsd_pkg.sv common/tsd_fifo.sv \
  common/tsd_ram_1r1w.sv mem/tsd_axi_read.sv mem/tsd_axi_write.sv mem/tsd_axi_err_log.sv \
  mem/tsd_slot_rsv.sv mem/tsd_mem_send.sv mem/tsd_mem_port.sv)
TSD_FILES_tsd_l2_mem     = $(addprefix $(TSD_ROOT)/rtl/,tsd_pkg.sv common/tsd_fifo.sv \
  common/tsd_ram_1r1w.sv common/tsd_rr_arb.sv l2/tsd_l2_pkg.sv l2/tsd_l2_pick.sv \
  mem/tsd_axi_read.sv mem/tsd_axi_write.sv mem/tsd_axi_err_log.sv l2/tsd_l2_axi.sv \
  l2/tsd_l2_mem.sv)
TSD_FILES_tsd_apb_regs   = $(addprefix $(TSD_ROOT)/rtl/,tsd_pkg.sv mem/tsd_err_log.sv \
  mem/tsd_maint.sv mem/tsd_apb_inj.sv mem/tsd_apb_regs.sv)

# Units of the two blocks that are laid out unit by unit, each read with its block's files
TSD_L1_UNITS = tsd_core_port tsd_tag_pipe tsd_data_array tsd_mshr_file tsd_mshr_waiters \
               tsd_store_buffer tsd_snoop_pipe tsd_wb_buffer tsd_l1_bus_port tsd_atomics \
               tsd_l1_maint
TSD_L2_UNITS = tsd_l2_tags tsd_l2_data tsd_l2_lookup tsd_l2_hitq tsd_l2_mshr
$(foreach unit,$(TSD_L1_UNITS),$(eval TSD_FILES_$(unit) = $$(TSD_FILES_tsd_l1)))
$(foreach unit,$(TSD_L2_UNITS),$(eval TSD_FILES_$(unit) = $$(TSD_FILES_tsd_l2_bank)))

export VERILOG_FILES = $(TSD_FILES_$(DESIGN_NAME))

# Build the L1 and L2 MSHR files with four MSHRs, because with eight each is past 40,000 cells.
# The L1 and the L2 bank are laid out whole at the same reduced size.
TSD_DEFINES_tsd_mshr_file = -DTSD_LAYOUT_MSHRS=4
TSD_DEFINES_tsd_l1        = -DTSD_LAYOUT_MSHRS=4
TSD_DEFINES_tsd_l2_mshr   = -DTSD_LAYOUT_L2_MSHRS=4
TSD_DEFINES_tsd_l2_bank   = -DTSD_LAYOUT_L2_MSHRS=4
export VERILOG_DEFINES = $(TSD_DEFINES_$(DESIGN_NAME))

export SDC_FILE      = $(TSD_ROOT)/syn/constraints.sdc

# Macros behind the RAM wrappers
TSD_MACROS = fakeram7_128x64 fakeram7_64x256 fakeram7_256x256 fakeram_256x64 \
             fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(TSD_MACROS),$(if $(filter fakeregfile_%,$(m)),\
  $(TSD_LEF_DIR)/$(m).lef,$(PLATFORM_DIR)/lef/$(m).lef))

# Block M4 in the register-file abstracts up to the macro edge, as the SRAM abstracts do. The
# platform's register-file abstracts leave open the strip between the pins and the power
# rails, which start 48 nm in, and the router then ends wires in it, within corner and
# end-of-line spacing of the rails. A larger blockage is always safe.
# The flow reads this file before it sets PLATFORM_DIR, so the platform folder is found from
# FLOW_HOME here.
TSD_LEF_DIR := $(TSD_ROOT)/build/pnr/lef
TSD_PLATFORM_DIR := $(or $(PLATFORM_DIR),$(if $(FLOW_HOME),$(FLOW_HOME)/platforms/$(PLATFORM)))
tsd_block_m4 = $(if $(1),$(if $(TSD_PLATFORM_DIR),$(shell mkdir -p $(TSD_LEF_DIR) && \
  lef=$(TSD_LEF_DIR)/$(1).lef && new=$$(mktemp $$lef.XXXXXX) && \
  { awk '/^  SIZE / {width = $$2; height = $$4} \
     /^  OBS/ {obs = 1} obs && /LAYER M4/ {m4 = 1} \
     m4 && /RECT/ {printf "    RECT 0 0 %s %s ;\n", width, height; m4 = 0; next} {print}' \
    $(TSD_PLATFORM_DIR)/lef/$(1).lef > $$new && ! cmp -s $$new $$lef && mv -f $$new $$lef; \
    rm -f $$new; })))
$(foreach m,$(filter fakeregfile_%,$(TSD_MACROS)),$(call tsd_block_m4,$(m)))
export ADDITIONAL_LIBS = $(foreach m,$(TSD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for synthesis, both corners for sign-off
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = $(or $(TSD_UTILIZATION_$(DESIGN_NAME)),40)
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2
export TNS_END_PERCENT  = 100

# Repair hold to 20 ps, because the routed wires move the fastest paths by a few picoseconds
# after the last repair
export HOLD_SLACK_MARGIN = 20

# Put pins on every track, because the fabric and the register block have more pins than
# half the tracks of a die sized by their logic
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Spread the L1 bus port, whose 2,903 pins need a longer edge than its logic gives even on
# every track
TSD_UTILIZATION_tsd_l1_bus_port = 12

# Size the L2 memory side for the 5,198 pins of its four bank ports, its bus agent and its AXI
# port. A larger die lengthens the clock tree, whose latency counts against the 15% of its
# read beats.
TSD_UTILIZATION_tsd_l2_mem = 35

# Leave the L2 bank room for hold buffers. Its clock tree spreads over 290 ps, so most of its
# inputs need padding, and at 40% the repair found the rows beside them full and left hold
# negative at both corners.
TSD_UTILIZATION_tsd_l2_bank = 30

# Time the reset once placement has buffered it. The hook sits before clock tree synthesis,
# because the flow's default run leaves out its post-placement repair step.
export PRE_CTS_TCL = $(TSD_ROOT)/syn/reset_timing.tcl

# Write the sign-off figures after the final report
export POST_FINAL_REPORT_TCL = $(TSD_ROOT)/syn/signoff_report.tcl

# Count the input budgets from the clock tree once it is built, and repair timing only after
# global routing. The repair at clock tree synthesis runs before the hook and would pad the
# inputs for hold against the ideal edge.
export POST_CTS_TCL = $(TSD_ROOT)/syn/input_latency.tcl
export SKIP_CTS_REPAIR_TIMING = 1
