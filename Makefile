# Gigha-TWA build and test

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

BUILD := build
RTL_F := rtl/gtw.f
FORMAL_F := rtl/gtw_formal.f
TOP := gtw_top
FORMAL_TOP := gtw_formal_top
LINT_WAIVERS := rtl/gtw_lint.vlt
HH_F := rtl/gtw_hh.f
HH_TOP := gtw_hh_top
HH_FORMAL_F := rtl/gtw_hh_formal.f
HH_FORMAL_TOP := gtw_hh_formal_top
HH_LINT_WAIVERS := rtl/gtw_hh_lint.vlt
# The engine uses part of Gigha-TWA's package and leaves open the outputs of shared units it does
# not need, so slang's unused-package and empty-output warnings are off for the engine alone.
HH_SLANG_WAIVERS := -Wno-unused-package-parameter -Wno-unused-package-typedef \
  -Wno-unused-package-subroutine -Wno-empty-output-connection
DU_F := rtl/gtw_du.f
DU_TOP := gtw_du_top
DU_FORMAL_F := rtl/gtw_du_formal.f
DU_FORMAL_TOP := gtw_du_formal_top
DU_LINT_WAIVERS := rtl/gtw_du_lint.vlt
# The counter, like the engine, uses part of the shared package and leaves shared outputs open.
DU_SLANG_WAIVERS := $(HH_SLANG_WAIVERS)

# Test runner with the simulator's options, also used by the synthesis runs
RUN_TESTS = SIM="$(SIM)" SIM_SEED="$(SIM_SEED)" RANDOM_INIT_FMT='$(call SIM_RANDOM_INIT,%s,%s)' \
  dv/run_tests.sh

# Steps of make ci: the first ones in order, then the long ones side by side, each with its own log.
# The mutants run before the others, because their equivalence proofs have a wall-clock limit that
# the coverage and formal steps beside them can push a proof past.
CI_STEPS := lint elab test mutants
CI_LONG_STEPS := coverage formal

.PHONY: all ci lint elab test mutants formal coverage synth synth-hh synth-du du-accuracy pnr pnr-hh pnr-du \
  clean print-tools

all: ci

# Run every CI step, timing each and failing at the end if any step failed
ci: | $(BUILD)
	@total_start=$$(date +%s); \
	for step in $(CI_STEPS); do \
	  start=$$(date +%s); \
	  echo "ci: $$step"; \
	  $(MAKE) --no-print-directory $$step; status=$$?; \
	  seconds=$$(($$(date +%s) - start)); \
	  if [ $$status -ne 0 ]; then \
	    echo "ci: $$step FAILED after $$seconds s"; exit 1; \
	  fi; \
	  echo "ci: $$step $$seconds s"; \
	done; \
	for step in $(CI_LONG_STEPS); do \
	  echo "ci: $$step started, log $(BUILD)/ci_$$step.log"; \
	  ( start=$$(date +%s); \
	    $(MAKE) --no-print-directory $$step > $(BUILD)/ci_$$step.log 2>&1; status=$$?; \
	    echo "$$status $$(($$(date +%s) - start))" > $(BUILD)/ci_$$step.status ) & \
	done; \
	wait; \
	failed=""; \
	for step in $(CI_LONG_STEPS); do \
	  echo "ci: output of $$step"; \
	  cat $(BUILD)/ci_$$step.log; \
	  read status seconds < $(BUILD)/ci_$$step.status || { status=1; seconds=0; }; \
	  if [ "$$status" -ne 0 ]; then \
	    echo "ci: $$step FAILED after $$seconds s"; failed="$$failed $$step"; \
	  else \
	    echo "ci: $$step $$seconds s"; \
	  fi; \
	done; \
	total=$$(($$(date +%s) - total_start)); \
	if [ -n "$$failed" ]; then echo "ci: FAILED:$$failed after $$total s"; exit 1; fi; \
	echo "ci: passed $(CI_STEPS) $(CI_LONG_STEPS) in $$total s"

$(BUILD):
	mkdir -p $(BUILD)

# Lint every shipped build with two front ends
lint: | $(BUILD)
	@echo "lint: full size"
	verilator --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -f $(RTL_F)
	slang --quiet -Weverything -Werror --top $(TOP) -f $(RTL_F)
	@echo "lint: formal size"
	verilator --lint-only -Wall --top-module $(FORMAL_TOP) $(LINT_WAIVERS) -f $(FORMAL_F)
	slang --quiet -Weverything -Werror --top $(FORMAL_TOP) -f $(FORMAL_F)
	@echo "lint: layout size"
	verilator --lint-only -Wall --top-module gtw_layout_top $(LINT_WAIVERS) -f layout/gtw_layout.f
	slang --quiet -Weverything -Werror --top gtw_layout_top -f layout/gtw_layout.f
	@echo "lint: heavy-hitter engine, full size"
	verilator --lint-only -Wall --top-module $(HH_TOP) $(HH_LINT_WAIVERS) -f $(HH_F)
	slang --quiet -Weverything -Werror $(HH_SLANG_WAIVERS) --top $(HH_TOP) -f $(HH_F)
	@echo "lint: heavy-hitter engine, formal size"
	verilator --lint-only -Wall --top-module $(HH_FORMAL_TOP) $(HH_LINT_WAIVERS) -f $(HH_FORMAL_F)
	slang --quiet -Weverything -Werror $(HH_SLANG_WAIVERS) --top $(HH_FORMAL_TOP) -f $(HH_FORMAL_F)
	@echo "lint: heavy-hitter engine, layout size"
	verilator --lint-only -Wall --top-module gtw_hh_layout_top $(HH_LINT_WAIVERS) -f layout/gtw_hh_layout.f
	slang --quiet -Weverything -Werror $(HH_SLANG_WAIVERS) --top gtw_hh_layout_top -f layout/gtw_hh_layout.f
	@echo "lint: distinct-user counter, full size"
	verilator --lint-only -Wall --top-module $(DU_TOP) $(DU_LINT_WAIVERS) -f $(DU_F)
	slang --quiet -Weverything -Werror $(DU_SLANG_WAIVERS) --top $(DU_TOP) -f $(DU_F)
	@echo "lint: distinct-user counter, formal size"
	verilator --lint-only -Wall --top-module $(DU_FORMAL_TOP) $(DU_LINT_WAIVERS) -f $(DU_FORMAL_F)
	slang --quiet -Weverything -Werror $(DU_SLANG_WAIVERS) --top $(DU_FORMAL_TOP) -f $(DU_FORMAL_F)
	@echo "lint: distinct-user counter, layout size"
	verilator --lint-only -Wall --top-module gtw_du_layout_top $(DU_LINT_WAIVERS) -f layout/gtw_du_layout.f
	slang --quiet -Weverything -Werror $(DU_SLANG_WAIVERS) --top gtw_du_layout_top -f layout/gtw_du_layout.f
	@echo "lint: distinct-user counter, generated constant table"
	python3 dv/scripts/gen_du_lc_table.py --check

# Check the elaborated design for latches, loops and bad drivers
elab: | $(BUILD)
	@echo "elab: full size"
	$(call ELAB_CMD,$(TOP),$(RTL_F))
	@echo "elab: formal size"
	$(call ELAB_CMD,$(FORMAL_TOP),$(FORMAL_F))
	@echo "elab: heavy-hitter engine, full size"
	$(call ELAB_CMD,$(HH_TOP),$(HH_F))
	@echo "elab: heavy-hitter engine, formal size"
	$(call ELAB_CMD,$(HH_FORMAL_TOP),$(HH_FORMAL_F))
	@echo "elab: distinct-user counter, full size"
	$(call ELAB_CMD,$(DU_TOP),$(DU_F))
	@echo "elab: distinct-user counter, formal size"
	$(call ELAB_CMD,$(DU_FORMAL_TOP),$(DU_FORMAL_F))

# Run unit and top-level tests and the register header check
test: | $(BUILD)
	python3 dv/scripts/check_regs_header.py
	python3 dv/scripts/du_groupby.py --selftest
	BUILD_DIR=$(abspath $(BUILD))/test $(RUN_TESTS)

# Run the deliberate test bugs of the mutant table against their tests
mutants: | $(BUILD)
	BUILD_DIR=$(abspath $(BUILD))/mutants SIM="$(SIM)" SIM_SEED="$(SIM_SEED)" SIM_ELAB="$(SIM_ELAB)" python3 dv/mutants/run.py
	BUILD_DIR=$(abspath $(BUILD))/mutants SIM="$(SIM)" SIM_SEED="$(SIM_SEED)" SIM_ELAB="$(SIM_ELAB)" \
	  python3 dv/mutants/run.py --table dv/mutants/hh_mutants.tsv
	BUILD_DIR=$(abspath $(BUILD))/mutants SIM="$(SIM)" SIM_SEED="$(SIM_SEED)" SIM_ELAB="$(SIM_ELAB)" \
	  python3 dv/mutants/run.py --table dv/mutants/du_mutants.tsv

# Prove every formal property at the formal size
formal: | $(BUILD)
	BUILD_DIR=$(abspath $(BUILD))/formal formal/run_formal.sh

# Measure line, branch and cover point coverage of each block's RTL over its tests. All three
# blocks run before the step fails, so that one log shows the figures of each.
coverage: | $(BUILD)
	@status=0; \
	BUILD_DIR=$(abspath $(BUILD))/coverage python3 dv/scripts/coverage.py --block gigha || status=1; \
	BUILD_DIR=$(abspath $(BUILD))/coverage_hh python3 dv/scripts/coverage.py --block hh || status=1; \
	BUILD_DIR=$(abspath $(BUILD))/coverage_du python3 dv/scripts/coverage.py --block du || status=1; \
	exit $$status

# Synthesize the full-size design and check the area and timing targets
synth: | $(BUILD)
	$(SYNTH_RUN)

# Synthesize the full-size heavy-hitter engine and check the same targets
synth-hh: | $(BUILD)
	$(MAKE) --no-print-directory synth TOP=$(HH_TOP) RTL_F=$(HH_F) SYNTH_DIR=$(abspath $(BUILD))/synth_hh \
	  SYNTH_TEST=hh:line_rate_uniform

# Synthesize the full-size distinct-user counter and check the same targets
synth-du: | $(BUILD)
	$(MAKE) --no-print-directory synth TOP=$(DU_TOP) RTL_F=$(DU_F) SYNTH_DIR=$(abspath $(BUILD))/synth_du \
	  SYNTH_TEST=du:line_rate_uniform

# Sweep the counter's estimator with its hash and check the accuracy targets
du-accuracy:
	python3 dv/scripts/du_accuracy.py

# Lay out the reduced-size block and check routing, timing, equivalence and the gate-level test
pnr: | $(BUILD)
	$(PNR_RUN)

# Lay out the reduced-size heavy-hitter engine and run the same checks
pnr-hh: | $(BUILD)
	$(MAKE) --no-print-directory pnr $(PNR_HH_VARS)

# Lay out the reduced-size distinct-user counter and run the same checks
pnr-du: | $(BUILD)
	$(MAKE) --no-print-directory pnr $(PNR_DU_VARS)

# Print the commands of the team tools that make ci calls
print-tools:
	@echo $(sort $(firstword $(SIM)) $(firstword $(SIM_ELAB)) $(firstword $(call ELAB_CMD,top,list)))

clean:
	rm -rf $(BUILD)
