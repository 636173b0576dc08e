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

.PHONY: all ci lint elab test mutants formal coverage synth pnr clean

all: ci

ci: lint test elab mutants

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

# Check the elaborated design for latches, loops and bad drivers
elab: | $(BUILD)
	@echo "elab: full size"
	$(call ELAB_CMD,$(TOP),$(RTL_F))
	@echo "elab: formal size"
	$(call ELAB_CMD,$(FORMAL_TOP),$(FORMAL_F))

# Run unit and top-level tests and the register header check
test: | $(BUILD)
	python3 dv/scripts/check_regs_header.py
	SIM="$(SIM)" SIM_SEED="$(SIM_SEED)" RANDOM_INIT_FMT='$(call SIM_RANDOM_INIT,%s,%s)' \
	  BUILD_DIR=$(abspath $(BUILD))/test dv/run_tests.sh

# Run the deliberate test bugs of the mutant table against their tests
mutants: | $(BUILD)
	SIM="$(SIM)" SIM_SEED="$(SIM_SEED)" SIM_ELAB="$(SIM_ELAB)" python3 dv/mutants/run.py

# Prove the formal properties at the formal size
formal: | $(BUILD)
	BUILD_DIR=$(abspath $(BUILD))/formal formal/run_formal.sh

# Measure line and branch coverage of the RTL over every test
coverage: | $(BUILD)
	python3 dv/scripts/coverage.py

# Synthesize the full-size design and check the area and timing targets
synth: | $(BUILD)
	$(SYNTH_RUN)

# Lay out the reduced-size block and check routing, timing, equivalence and the gate-level test
pnr: | $(BUILD)
	$(PNR_RUN)

clean:
	rm -rf $(BUILD)
