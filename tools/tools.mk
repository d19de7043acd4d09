# Tool commands of the flow
#
# Every command, option and message of the simulator, the synthesis tool, the router and the
# equivalence checker stays in this folder, so a change of tools touches nothing else.

SIM        ?= poppy
SYN        ?= gatesyn

# Simulation for the test runner, which substitutes FILELIST, TOP, SEED and ARGS; registers
# start random
SIM_TEMPLATE = $(SIM) sim -f FILELIST --top TOP --seed SEED -initreg random:SEED ARGS

# Elaboration checks: no latch, no combinational loop, no undriven or multiply driven net;
# $(4) lists top parameters as name=value
ELAB_CMD    = $(SYN) lint --top $(1) --rules chip --no-latches --portable $(foreach m,$(3),--ours $(m)) $(foreach p,$(4),-G $(p)) -f $(2)

# Synthesis of one block: $(1) top, $(2) file list, $(3) output folder
SYNTH_CMD   = $(SYN) tools/synth.tcl $(1) $(2) $(3)
