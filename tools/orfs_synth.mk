# Synthesis step read into the layout flow's make

# Run gatesyn on the flow's own variables, so the netlist and the layout see one config
.PHONY: tsd-synth
tsd-synth:
	mkdir -p $(RESULTS_DIR) $(REPORTS_DIR) $(LOG_DIR)
	rm -rf $(RESULTS_DIR)/1_* $(REPORTS_DIR)/synth_*
	SYNTH_GATESYN_STAGES=$(RESULTS_DIR)/1_2_stages gatesyn --orfs 2>&1 | tee $(LOG_DIR)/1_2_gatesyn.log
	cp $(RESULTS_DIR)/1_synth.sdc $(RESULTS_DIR)/1_2_yosys.sdc
