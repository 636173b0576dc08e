# Release layout check with gatesyn, laypnr, eqcheck and Poppy at the reduced size

PNR_DIR = $(BUILD)/pnr
PNR_TOP = gtw_layout_top
PNR_FILE_LIST = layout/gtw_layout.f
PNR_CONFIG = layout/config.mk
PNR_NICKNAME = gtw
PNR_GATE_TB = dv/gate/gtw_gate_tb.sv
PNR_SDC = syn/gtw.sdc
PNR_THREADS = $(shell nproc)

# The heavy-hitter engine runs the same recipe with its own block, bench and folder
PNR_HH_DIR = $(BUILD)/pnr_hh
PNR_HH_TOP = gtw_hh_layout_top
PNR_HH_FILE_LIST = layout/gtw_hh_layout.f
PNR_HH_CONFIG = layout/hh_config.mk
PNR_HH_NICKNAME = gtw_hh
PNR_HH_GATE_TB = dv/gate/gtw_hh_gate_tb.sv
PNR_HH_VARS = PNR_DIR=$(PNR_HH_DIR) PNR_TOP=$(PNR_HH_TOP) PNR_FILE_LIST=$(PNR_HH_FILE_LIST) \
  PNR_CONFIG=$(PNR_HH_CONFIG) PNR_NICKNAME=$(PNR_HH_NICKNAME) PNR_GATE_TB=$(PNR_HH_GATE_TB)

# So does the distinct-user counter
PNR_DU_DIR = $(BUILD)/pnr_du
PNR_DU_TOP = gtw_du_layout_top
PNR_DU_FILE_LIST = layout/gtw_du_layout.f
PNR_DU_CONFIG = layout/du_config.mk
PNR_DU_NICKNAME = gtw_du
PNR_DU_GATE_TB = dv/gate/gtw_du_gate_tb.sv
PNR_DU_VARS = PNR_DIR=$(PNR_DU_DIR) PNR_TOP=$(PNR_DU_TOP) PNR_FILE_LIST=$(PNR_DU_FILE_LIST) \
  PNR_CONFIG=$(PNR_DU_CONFIG) PNR_NICKNAME=$(PNR_DU_NICKNAME) PNR_GATE_TB=$(PNR_DU_GATE_TB)

# Synthesis with the libraries and rules of synth.mk, keeping the stages for eqcheck
PNR_SYNTH_DIR = $(PNR_DIR)/synth
PNR_NETLIST = $(PNR_SYNTH_DIR)/$(PNR_TOP).v
PNR_SYNTH_CMD = $(SYNTH) --top $(PNR_TOP) \
  $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix --lef ,$(SYNTH_LEFS)) \
  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') $(addprefix -D ,$(SYNTH_DEFINES)) \
  --mem-max-bits $(SYNTH_FLOP_MAX_BITS) --reset $(SYNTH_RESET) --same-polarity \
  --effort $(SYNTH_EFFORT) --threads $(PNR_THREADS) --sdc $(PNR_SDC) \
  --stages $(PNR_SYNTH_DIR)/stages --stat $(PNR_SYNTH_DIR)/cells.txt \
  -o $(PNR_NETLIST) -f $(PNR_FILE_LIST)

# OpenROAD-flow-scripts run by laypnr
PNR_EXE_PATH = $(shell command -v $(PNR_EXE))
PNR_FLOW_DIR = $(PNR_DIR)/flow
PNR_RESULTS = $(PNR_FLOW_DIR)/results/asap7/$(PNR_NICKNAME)/base
PNR_REPORTS = $(PNR_FLOW_DIR)/reports/asap7/$(PNR_NICKNAME)/base
PNR_FLOW_CMD = MAKEFLAGS= $(MAKE) --no-print-directory -C $(PNR_FLOW_DIR) \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  WORK_HOME=$(abspath $(PNR_FLOW_DIR)) OPENROAD_EXE=$(PNR_EXE_PATH) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) NUM_CORES=$(PNR_THREADS)

# Routed netlist against the RTL in one proof, guided by the synthesis stages. Macros are
# compared at their pins. eqcheck wants its inputs one folder below the folder it runs in.
# The reference holds x where the RTL reads past the end of an array and in two unique case
# statements (ref_findings.txt), so golden_x is dont_care. The reference is written right
# after synthesis, so that both read the same sources even if these change during layout.
PNR_EQUIV_DIR = $(PNR_DIR)/equiv
PNR_EQUIV_WALL = 3600
PNR_REF_CMD = $(SYNTH) ref --top $(PNR_TOP) $(addprefix --lib ,$(SYNTH_LIBS)) \
  $(addprefix -D ,$(SYNTH_DEFINES)) --findings $(PNR_EQUIV_DIR)/ref_findings.txt \
  -o $(PNR_EQUIV_DIR)/in/ref.v -f $(PNR_FILE_LIST)
define PNR_EQUIV_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$(PNR_TOP)'
verilog_design2_top: '$(PNR_TOP)'
liberty_files: [$(subst $(PNR_SPACE),$(PNR_COMMA)$(PNR_SPACE),$(strip $(foreach lib,$(SYNTH_LIBS),'$(lib)')))]
mode: replace
clock: ['i_clk']
golden_x: dont_care
coarse_cells: true
hints: ['in/stages']
budget_wall_s: $(PNR_EQUIV_WALL)
report_json: 'report.json'
trace_vcd: 'difference.vcd'
endef
export PNR_EQUIV_JOB
PNR_COMMA := ,
PNR_SPACE := $(subst ,, )

# Gate-level test of the synthesized netlist from X, with the kit's cell models
PNR_GATE_DIR = $(PNR_DIR)/gate
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
PNR_MACRO_MODEL = syn/models/$(SYNTH_MACRO).sv
PNR_GATE_TOP = $(basename $(notdir $(PNR_GATE_TB)))
PNR_GATE_CMD = $(SIM) -nospecify --timescale 1ns/1ps --top $(PNR_GATE_TOP) --seed 1 \
  $(PNR_CELL_MODELS) $(PNR_MACRO_MODEL) $(PNR_NETLIST) $(PNR_GATE_TB)

# Synthesize, lay out, prove and simulate. The equivalence check and the gate-level test
# still run when the layout checks fail, and the summary at the end decides.
define PNR_RUN
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PNR_EXE_PATH)" || { echo "pnr: $(PNR_EXE) is not on PATH"; exit 1; }
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_SYNTH_DIR) $(PNR_FLOW_DIR) $(PNR_EQUIV_DIR)/in $(PNR_GATE_DIR)
	@echo "pnr: synthesizing $(PNR_TOP), log $(PNR_SYNTH_DIR)/synth.log"
	@$(PNR_SYNTH_CMD) > $(PNR_SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 30 $(PNR_SYNTH_DIR)/synth.log; echo "pnr: synthesis failed"; exit 1; }
	@grep -h "FLOW-040" $(PNR_SYNTH_DIR)/synth.log | sed 's/^/pnr: /'
	@echo "pnr: writing the equivalence reference, log $(PNR_EQUIV_DIR)/ref.log"
	@$(PNR_REF_CMD) > $(PNR_EQUIV_DIR)/ref.log 2>&1 \
	  || { tail -n 30 $(PNR_EQUIV_DIR)/ref.log; echo "pnr: reference failed"; exit 1; }
	@echo "pnr: place and route, log $(PNR_FLOW_DIR)/flow.log"
	@$(PNR_FLOW_CMD) > $(PNR_FLOW_DIR)/flow.log 2>&1 \
	  || { tail -n 40 $(PNR_FLOW_DIR)/flow.log; echo "pnr: layout flow failed"; exit 1; }
	@sed 's/^/pnr: /' $(PNR_REPORTS)/signoff.txt
	-@echo "pnr: equivalence of the RTL and the routed netlist, log $(PNR_EQUIV_DIR)/eqcheck.log"; \
	  cp $(PNR_RESULTS)/6_final.v $(PNR_EQUIV_DIR)/in/routed.v \
	    && cp -r $(PNR_SYNTH_DIR)/stages $(PNR_EQUIV_DIR)/in/stages \
	    && echo "$$PNR_EQUIV_JOB" > $(PNR_EQUIV_DIR)/job.yaml \
	    || { echo "pnr: routed netlist or stages missing"; exit 1; }; \
	  (cd $(PNR_EQUIV_DIR) && $(EQUIV) --config job.yaml > eqcheck.log 2>&1); status=$$?; \
	  echo "pnr: eqcheck exit $$status"; \
	  grep "Verdict" $(PNR_EQUIV_DIR)/eqcheck.log | sed 's/^.*Verdict/pnr: verdict/' | cut -c1-100; \
	  test $$status -eq 0 && touch $(PNR_EQUIV_DIR)/pass
	-@echo "pnr: gate-level test, log $(PNR_GATE_DIR)/sim.log"; \
	  $(PNR_GATE_CMD) > $(PNR_GATE_DIR)/sim.log 2>&1; \
	  status=$$?; grep "^gate test" $(PNR_GATE_DIR)/sim.log | sed 's/^/pnr: /'; \
	  test $$status -eq 0 && grep -qx "gate test: pass" $(PNR_GATE_DIR)/sim.log && touch $(PNR_GATE_DIR)/pass
	@fail=0; \
	  if grep -qx "result: pass" $(PNR_REPORTS)/signoff.txt; then echo "pnr: layout checks pass"; \
	  else echo "pnr: layout checks FAIL, see $(PNR_REPORTS)/signoff.txt"; fail=1; fi; \
	  if test -f $(PNR_EQUIV_DIR)/pass; then echo "pnr: equivalence pass"; \
	  else echo "pnr: equivalence FAIL"; fail=1; fi; \
	  if test -f $(PNR_GATE_DIR)/pass; then echo "pnr: gate-level test pass"; \
	  else echo "pnr: gate-level test FAIL"; fail=1; fi; \
	  exit $$fail
endef
