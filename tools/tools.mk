# Tool commands of the flow
#
# Every command, option and message of the simulator, the synthesis tool, the router and the
# equivalence checker stays in this folder, so a change of tools touches nothing else.

SIM        ?= poppy
SYN        ?= gatesyn

# Simulation for the test runner, which substitutes FILELIST, TOP, SEED, START and ARGS. Any
# work the simulator keeps goes under the build folder. Run each simulation on one thread,
# because the runner already runs one simulation a core, and eight threads each spent 40% more
# processor time for the same output on a loaded machine. Build and write output on one thread
# too, for the same reason: the default build threads cost a third more processor time over ten
# tests of every bench size. End a run at its SIM_ERROR_LIMIT-th error, 100 by default, because
# a checker that fires every cycle otherwise fills the disk until the wall-clock limit. The
# mutant runner sets it to 1, since the first error already kills a fault.
SIM_CACHE       = $(BUILD_DIR)/sim
SIM_ERROR_LIMIT ?= 100
SIM_TEMPLATE    = $(SIM) sim --cache $(SIM_CACHE) --threads 1 --build-threads 1 --stop-after-errors $(SIM_ERROR_LIMIT) \
                  -f FILELIST --top TOP --seed SEED START ARGS

# Start state of the design under test. With random, the runner puts SIM_START_TEMPLATE in place
# of START once for each module that the bench names as its design, with MODULE replaced. Those
# modules and everything below them run in two states from values drawn from the seed, while
# the bench stays four-state. With x, or for a bench that names no design module, START takes
# SIM_START_UNKNOWN: every register starts unknown and only primitive tables start random. The
# two cannot be given together.
SIM_START         ?= random
SIM_START_UNKNOWN  = -initreg random:SEED
SIM_START_TEMPLATE_random = --two-state=random:SEED --two-state-module MODULE
SIM_START_TEMPLATE_x      =
ifeq ($(filter random x,$(SIM_START)),)
$(error SIM_START must be random or x, not '$(SIM_START)')
endif
SIM_START_TEMPLATE = $(SIM_START_TEMPLATE_$(SIM_START))

# Elaboration checks: no latch, no combinational loop, no undriven or multiply driven net, and
# no unknown value that reaches a decision (SV-217, SV-295) unless elab_accepted.txt lists it;
# $(4) lists top parameters as name=value
ELAB_CMD    = tools/elab_check.sh $(SYN) lint --top $(1) --rules chip --no-latches --portable $(foreach m,$(3),--ours $(m)) $(foreach p,$(4),-G $(p)) -f $(2)

# Synthesis of one block, then timing of its written netlist: $(1) top, $(2) file list, $(3)
# output folder, $(4) top parameters as name=value
SYNTH_CMD   = $(SYN) tools/synth.tcl $(1) $(2) $(3) $(4) && \
              $(SYN) tools/retime.tcl $(1) $(3)/netlist.v $(3)/retime $(4)

# Synthesis of the full-size design with blocks: as SYNTH_CMD, with $(5) the modules built as
# blocks, each in its own area with its port buffers in the netlist, and each then also timed
# alone
SYNTH_TOP_CMD = TSD_BLOCK_PORT_BUFFERS=1 $(SYN) tools/synth.tcl $(1) $(2) $(3) $(4) $(5) && \
                $(SYN) tools/retime.tcl $(1) $(3)/netlist.v $(3)/retime $(4) && \
                tools/retime_blocks.sh $(3) $(5)
SYNTH_SUMMARY = tools/synth_summary.sh

# Layout of one block under OpenROAD-flow-scripts: $(1) block; laypnr stands in for openroad
PNR_CORES   ?= 2
PNR_CMD      = tools/pnr.sh $(1) $(PNR_CORES)
PNR_SUMMARY  = tools/pnr_summary.sh

# Equivalence of the routed netlist of a block with its RTL: $(1) block
EQUIV_CMD    = tools/equiv.sh $(1)

# Gate-level simulation of a netlist from unknown state with the ASAP7 cell models: $(1) file
# list, $(2) netlist, $(3) top, $(4) seed
GATE_CELLS   = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM_CMD = $(SIM) sim --cache $(SIM_CACHE) -f $(1) $(2) $(GATE_CELLS) -nospecify --timescale 1ns/1ps \
               -D TSD_NETLIST --top $(3) --seed $(4)
