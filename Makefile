# Tsodilo-L1D build and test

include tools/tools.mk

SHELL        := /bin/bash
BUILD_DIR    ?= build
JOBS         ?= $(shell nproc)
FORMAL_JOBS  ?= $(JOBS)
MUTANT_JOBS  ?= $(JOBS)

BUS_ONLY_F   := rtl/tsd_bus_only.f
L2_F         := rtl/tsd_l2.f
MACROS_F     := rtl/macros.f
MACRO_FILES  := $(shell grep -v '^\s*\(#\|$$\)' $(MACROS_F))
TOP          := tsd_top

VERILATOR    ?= verilator
SLANG        ?= slang
RUMUR        ?= rumur
MODEL_CC     ?= cc -O2 -mcx16

.PHONY: all ci lint lint-verilator lint-slang test test-full test-one test-seeds elab model model-drain model-cex coverage coverage-ci formal formal-full mutants synth pnr equiv gate-sim clean

all: ci

# Checks run by continuous integration
ci: lint test elab mutants formal coverage-ci

# Lint every shipped build at two sizes, the eight runs side by side
LINT_RUNS    := $(foreach build,bus l2,$(foreach cores,2 8,$(build)-$(cores)))
lint_build_f  = $(if $(filter l2-%,$(1)),$(L2_F),$(BUS_ONLY_F))
lint_cores    = $(lastword $(subst -, ,$(1)))

lint:
	@$(MAKE) -s -j $(JOBS) --output-sync=target lint-verilator lint-slang

lint-verilator: $(addprefix lint-verilator-,$(LINT_RUNS))
lint-slang: $(addprefix lint-slang-,$(LINT_RUNS))

lint-verilator-%:
	@echo "lint: Verilator -Wall, $(if $(filter l2-%,$*),L2,bus-only) build, $(call lint_cores,$*) cores"
	@$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(MACROS_F) -f $(call lint_build_f,$*) \
	  --top-module $(TOP) -GNumCores=$(call lint_cores,$*) $(if $(filter l2-%,$*),-GBuild=1)

lint-slang-%:
	@echo "lint: slang, $(if $(filter l2-%,$*),L2,bus-only) build, $(call lint_cores,$*) cores"
	@$(SLANG) --quiet -f $(MACROS_F) -f $(call lint_build_f,$*) --top $(TOP) -G NumCores=$(call lint_cores,$*) \
	  $(if $(filter l2-%,$*),-G Build=tsd_pkg::BUILD_L2)

# Unit and top-level tests of dv/tests.list, without the release tests of dv/release_tests.list
RELEASE_LIST := dv/release_tests.list
SIM_VARS      = SIM_TEMPLATE='$(SIM_TEMPLATE)' SIM_START_TEMPLATE='$(SIM_START_TEMPLATE)' SIM_START_UNKNOWN='$(SIM_START_UNKNOWN)'

test:
	@$(SIM_VARS) TEST_SKIP=$(RELEASE_LIST) TEST_JOBS=$(JOBS) dv/run_tests.sh

# Every test of dv/tests.list, for a release
test-full:
	@$(SIM_VARS) TEST_JOBS=$(JOBS) dv/run_tests.sh

test-one:
	@test -n "$(TEST)" || { echo "usage: make test-one TEST=name"; exit 1; }
	@SIM_TEMPLATE='$(SIM_TEMPLATE)' SIM_START_TEMPLATE='$(SIM_START_TEMPLATE)' SIM_START_UNKNOWN='$(SIM_START_UNKNOWN)' TEST_JOBS=1 dv/run_tests.sh '^$(TEST)$$'

# Random top-level mixes again on SEEDS further seeds each, outside continuous integration. A
# line of dv/tests.list is taken when its bench is a top one and its test is the random mix alone
# (random, or bad_be with its malformed requests), and not already a seed of the sweep. Two-core
# runs go first, since the eight-core ones take minutes each, and each group runs seed by seed,
# so that a sweep stopped early has reached every test. SEED_TESTS selects runs by name.
SEEDS        ?= 10
SEED_BASE    ?= 100
SEED_TESTS   ?= .
SEED_DIR     := $(BUILD_DIR)/seeds
SEED_TIMEOUT ?= 1800

test-seeds:
	@mkdir -p $(SEED_DIR)
	@awk -v count=$(SEEDS) -v base=$(SEED_BASE) ' \
	  $$3 ~ /^tsd_tb_/ && $$0 ~ / \+test=(random|bad_be)( |$$)/ && $$1 !~ /_seed[0-9]+$$/ { \
	    group = ($$3 ~ /_c8$$/) ? 2 : 1; \
	    tests[group, ++size[group]] = $$0; \
	  } \
	  END { \
	    for (group = 1; group <= 2; group++) \
	      for (seed = base + 1; seed <= base + count; seed++) \
	        for (entry = 1; entry <= size[group]; entry++) { \
	          split(tests[group, entry], field, " "); \
	          line = field[1] "_seed" seed " " field[2] " " field[3] " " seed; \
	          for (extra = 5; extra in field; extra++) line = line " " field[extra]; \
	          print line; \
	        } \
	  }' dv/tests.list > $(SEED_DIR)/tests.list
	@echo "test-seeds: $$(awk -v p='$(SEED_TESTS)' '$$1 ~ p' $(SEED_DIR)/tests.list | wc -l) runs of $(SEED_DIR)/tests.list"
	@SIM_TEMPLATE='$(SIM_TEMPLATE)' SIM_START_TEMPLATE='$(SIM_START_TEMPLATE)' SIM_START_UNKNOWN='$(SIM_START_UNKNOWN)' TEST_LIST=$(SEED_DIR)/tests.list TEST_LOGS=$(SEED_DIR)/logs \
	  TEST_JOBS=3 TEST_TIMEOUT=$(SEED_TIMEOUT) dv/run_tests.sh '$(SEED_TESTS)'

# Elaboration checks of both builds, at the default of eight cores and at an odd count, side by side
ELAB_ODD_CORES ?= 5
ELAB_RUNS      := bus-8 l2-8 bus-$(ELAB_ODD_CORES) l2-$(ELAB_ODD_CORES)

elab:
	@$(MAKE) -s -j $(JOBS) --output-sync=target $(addprefix elab-,$(ELAB_RUNS))

elab-%:
	@echo "elab: $(if $(filter l2-%,$*),L2,bus-only) build, top $(TOP), $(call lint_cores,$*) cores"
	@$(call ELAB_CMD,$(TOP),$(call lint_build_f,$*),$(MACRO_FILES),$(if $(filter %-8,$*),,NumCores=$(call lint_cores,$*)) $(if $(filter l2-%,$*),Build=1))

# Protocol models, outside continuous integration. The protocol model runs a
# second time on two lines, which cannot also hold three caches, two IDs and
# the merged LR and SC within the five minutes of a run.
MODELS := tsd_protocol tsd_protocol_lines tsd_pipeline
PROTOCOL_LINES_SED := -e 's/^  NCACHE : 3;/  NCACHE : 2;/' -e 's/^  NLINE  : 1;/  NLINE  : 2;/' \
  -e 's/^  NID    : 2;/  NID    : 1;/' -e 's/^  LRSC_MERGE : true;/  LRSC_MERGE : false;/' \
  -e 's/^  MEM_ERRORS : true;/  MEM_ERRORS : false;/'

model: $(addprefix $(BUILD_DIR)/model/,$(MODELS))
	@for m in $(MODELS); do \
	  echo "model: $$m"; \
	  /usr/bin/time -f "model: $$m took %e s" $(BUILD_DIR)/model/$$m || exit 1; \
	done

$(BUILD_DIR)/model/%: model/%.m
	@mkdir -p $(dir $@)
	$(RUMUR) $< --output $@.c
	$(MODEL_CC) $@.c -o $@ -lpthread

$(BUILD_DIR)/model/tsd_protocol_lines: model/tsd_protocol.m
	@mkdir -p $(dir $@)
	@sed $(PROTOCOL_LINES_SED) $< > $@.m
	@test $$(grep -c -E '^  (NCACHE : 2|NLINE  : 2|NID    : 1|LRSC_MERGE : false|MEM_ERRORS : false);' $@.m) -eq 5 \
	  || { echo "model: tsd_protocol_lines configuration not found"; exit 1; }
	$(RUMUR) $@.m --output $@.c
	$(MODEL_CC) $@.c -o $@ -lpthread

# The pipeline model with its drain check on, which runs far past the five minutes of make model
model-drain:
	@mkdir -p $(BUILD_DIR)/model/drain
	@sed -e 's/^  CHECK_DRAIN : false;/  CHECK_DRAIN : true;/' model/tsd_pipeline.m \
	  > $(BUILD_DIR)/model/drain/tsd_pipeline.m
	@grep -q "^  CHECK_DRAIN : true;" $(BUILD_DIR)/model/drain/tsd_pipeline.m \
	  || { echo "model-drain: CHECK_DRAIN not found"; exit 1; }
	$(RUMUR) $(BUILD_DIR)/model/drain/tsd_pipeline.m --output $(BUILD_DIR)/model/drain/tsd_pipeline.c
	$(MODEL_CC) $(BUILD_DIR)/model/drain/tsd_pipeline.c -o $(BUILD_DIR)/model/drain/tsd_pipeline -lpthread
	@echo "model-drain: tsd_pipeline"
	@/usr/bin/time -f "model-drain: took %e s" $(BUILD_DIR)/model/drain/tsd_pipeline

# Each review fix switched off must give its counterexample
PROTOCOL_CEX := DR01 DR04 DR05 DR07 DR09
PIPELINE_CEX := DR01 DR04 DR05 DR07 AMO_ROW

model-cex:
	@mkdir -p $(BUILD_DIR)/model/cex
	@for spec in $(addprefix tsd_protocol:,$(PROTOCOL_CEX)) $(addprefix tsd_pipeline:,$(PIPELINE_CEX)); do \
	  m=$${spec%%:*}; fix=$${spec##*:}; out=$(BUILD_DIR)/model/cex/$${m}_$$fix; \
	  sed -e "s/^  FIX_$$fix : true;/  FIX_$$fix : false;/" model/$$m.m | \
	    if [ $$fix = DR09 ]; then sed $(PROTOCOL_LINES_SED); else cat; fi > $$out.m; \
	  grep -q "FIX_$$fix : false;" $$out.m || { echo "model-cex: FIX_$$fix not found in $$m"; exit 1; }; \
	  $(RUMUR) $$out.m --output $$out.c && $(MODEL_CC) $$out.c -o $$out -lpthread || exit 1; \
	  timeout 300 $$out > $$out.log 2>&1; code=$$?; \
	  found=$$(grep -m1 -E '[1-9][0-9]* error\(s\) found' $$out.log); \
	  if [ $$code -eq 0 ] || [ $$code -eq 124 ] || [ -z "$$found" ]; then \
	    echo "model-cex: $$m with FIX_$$fix off gave no counterexample (exit $$code)"; exit 1; \
	  fi; \
	  echo "model-cex: $$m with FIX_$$fix off fails as expected:$$(sed -n '/error trace for the error/{n;n;p;q}' $$out.log)"; \
	done

# Line and branch coverage of the RTL and the test plan's cover points over every test
coverage:
	@COV_JOBS=$(JOBS) dv/coverage.sh

# The same over a subset of make test with the same coverage, for continuous integration
coverage-ci:
	@COV_JOBS=$(JOBS) dv/coverage.sh --only dv/coverage/ci_tests.list --uncovered dv/coverage/ci_uncovered.list

# Formal proofs of the bus fabric and the memory port with SymbiYosys, the tasks that fit CI
formal:
	@FORMAL_DIR=$(BUILD_DIR)/formal FORMAL_JOBS=$(FORMAL_JOBS) formal/run.sh ci

# The deepest bounded tasks, outside continuous integration
formal-full:
	@FORMAL_DIR=$(BUILD_DIR)/formal FORMAL_JOBS=$(FORMAL_JOBS) formal/run.sh full

# One-line faults of dv/mutants, each run against its test
mutants:
	@MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh

# Synthesis at 400 MHz of one L1, the bus fabric and one L2 bank, then of the full-size design
# with eight cores in both builds, outside continuous integration. The full-size design is built
# with each L1 and each L2 bank as a block in its own area. Each netlist is timed again after it
# is written, each block of the full-size design also alone, and the summary lists every
# block's and every named stage's worst slack.
synth:
	@mkdir -p $(BUILD_DIR)/synth
	$(call SYNTH_CMD,tsd_l1,rtl/tsd_l1.f,$(BUILD_DIR)/synth/tsd_l1)
	$(call SYNTH_CMD,tsd_bus_fabric,$(BUS_ONLY_F),$(BUILD_DIR)/synth/tsd_bus_fabric)
	$(call SYNTH_CMD,tsd_l2_bank,rtl/tsd_l2_bank.f,$(BUILD_DIR)/synth/tsd_l2_bank)
	$(call SYNTH_TOP_CMD,tsd_top,$(BUS_ONLY_F),$(BUILD_DIR)/synth/tsd_top_bus_only,NumCores=8,tsd_l1)
	$(call SYNTH_TOP_CMD,tsd_top,$(L2_F),$(BUILD_DIR)/synth/tsd_top_l2,NumCores=8 Build=1,tsd_l1 tsd_l2_bank)
	@$(SYNTH_SUMMARY) $(BUILD_DIR)/synth

# Layout of each block, largest first and PNR_JOBS blocks at a time, outside continuous
# integration. The L1 and the L2 bank are laid out unit by unit, and also whole at a reduced
# size (syn/config.mk).
PNR_JOBS     ?= 2
PNR_BLOCKS   ?= tsd_l1 tsd_l2_bank tsd_l2_mshr tsd_mem_port tsd_l2_mem tsd_tag_pipe tsd_mshr_file tsd_core_port \
                tsd_data_array tsd_wb_buffer tsd_atomics tsd_bus_fabric tsd_l2_lookup tsd_l2_data \
                tsd_l2_hitq tsd_apb_regs tsd_store_buffer tsd_mshr_waiters tsd_snoop_pipe \
                tsd_l1_bus_port tsd_l2_tags tsd_l1_maint

pnr:
	@status=0; \
	printf '%s\n' $(PNR_BLOCKS) | xargs -P $(PNR_JOBS) -I BLOCK $(call PNR_CMD,BLOCK) || status=1; \
	echo "pnr: sign-off figures"; \
	$(PNR_SUMMARY) $(PNR_BLOCKS) || status=1; \
	exit $$status

# Equivalence of each routed netlist with its RTL, after make pnr
equiv:
	@printf '%s\n' $(PNR_BLOCKS) | xargs -P $(PNR_JOBS) -I BLOCK $(call EQUIV_CMD,BLOCK)

# Gate-level simulation, with every register starting unknown. The fabric's netlists from
# make pnr run the fabric unit test and the reset bench. The two-core top is synthesized here in
# each build, with the macros as their simulation models, and runs a random mix against the
# reference model and the reset bench.
GATE_DIR     := $(BUILD_DIR)/gate
GATE_RESULTS := $(BUILD_DIR)/pnr/tsd_bus_fabric/results/asap7/tsd_bus_fabric/base
GATE_TOPS    := bus:0:$(BUS_ONLY_F):tsd_tb_c2 l2:1:$(L2_F):tsd_tb_l2_c2
GATE_RANDOM  := +test=random +ops=600 +quiet

# Run one gate-level simulation and judge it by its exit code and summary line: $(1) file list,
# $(2) netlist, $(3) top, $(4) plusargs, $(5) name
gate_run = log=$(GATE_DIR)/$(5).log; \
  echo "gate-sim: $(5): $(3) on $(2)"; \
  $(call GATE_SIM_CMD,$(1),$(2),$(3),1) $(4) > $$log 2>&1; code=$$?; \
  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1); \
  if [ $$code -eq 0 ] && [[ "$$summary" =~ ' 0 failed' ]]; then \
    echo "gate-sim: $(5) passed: $$summary"; \
  else \
    echo "gate-sim: $(5) FAILED (exit $$code, $${summary:-no summary line}), see $$log"; \
    status=1; \
  fi

gate-sim:
	@mkdir -p $(GATE_DIR)
	@status=0; \
	for netlist in 1_2_yosys 6_final; do \
	  file=$(GATE_RESULTS)/$$netlist.v; \
	  if [ ! -f $$file ]; then echo "gate-sim: no $$file, run make pnr first"; status=1; continue; fi; \
	  $(call gate_run,dv/gate/tb_fabric_netlist.f,$$file,tb_fabric,,tb_fabric_$$netlist); \
	  $(call gate_run,dv/gate/tb_fabric_reset_x.f,$$file,tb_fabric_reset_x,,tb_fabric_reset_x_$$netlist); \
	done; \
	for spec in $(GATE_TOPS); do \
	  IFS=: read -r build value list bench <<< "$$spec"; \
	  out=$(GATE_DIR)/tsd_top_$$build; \
	  echo "gate-sim: synthesis of the two-core top, $$build build"; \
	  if ! $(call SYNTH_CMD,tsd_top,$$list,$$out,NumCores=2 Build=$$value tsd_l1 tsd_bus_fabric) > $$out.log 2>&1; then \
	    echo "gate-sim: synthesis of the $$build build failed, see $$out.log"; status=1; continue; \
	  fi; \
	  $(call gate_run,dv/gate/tb_top_netlist.f,$$out/netlist.v,$$bench,$(GATE_RANDOM),top_random_$$build); \
	  $(call gate_run,dv/gate/tb_top_reset_x.f,$$out/netlist.v,tb_top_reset_x,,top_reset_x_$$build); \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
