# Synthesis with gatesyn at the ASAP7 slow corner

SYNTH_DIR = $(BUILD)/synth
SYNTH_TOP = $(TOP)
SYNTH_FILE_LIST = $(RTL_F)
SYNTH_SDC = syn/gtw.sdc
SYNTH_RESET = i_rst_n
SYNTH_TEST = top:line_rate_uniform
SYNTH_EFFORT = high
SYNTH_THREADS = $(shell nproc)

# RVT cells at SS, and the 1R1W register-file macro
SYNTH_PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
SYNTH_MACRO = fakeregfile_128x64
SYNTH_LIBS = $(addprefix $(SYNTH_PLATFORM_DIR)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_MACRO).lib)
SYNTH_LEFS = $(addprefix $(SYNTH_PLATFORM_DIR)/lef/, \
  asap7_tech_1x_201209.lef \
  asap7sc7p5t_28_R_1x_220121a.lef \
  $(SYNTH_MACRO).lef)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Arrays above this size are built from macros
SYNTH_DEFINES = GTW_RAM_MACROS
SYNTH_FLOP_MAX_BITS = 4096

SYNTH_ENV = SYNTH_TOP='$(SYNTH_TOP)' SYNTH_FILE_LIST='$(SYNTH_FILE_LIST)' \
  SYNTH_SDC='$(SYNTH_SDC)' SYNTH_OUT_DIR='$(SYNTH_DIR)' \
  SYNTH_PLATFORM_DIR='$(SYNTH_PLATFORM_DIR)' SYNTH_LIBS='$(SYNTH_LIBS)' \
  SYNTH_LEFS='$(SYNTH_LEFS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
  SYNTH_DEFINES='$(SYNTH_DEFINES)' SYNTH_FLOP_MAX_BITS='$(SYNTH_FLOP_MAX_BITS)' \
  SYNTH_RESET='$(SYNTH_RESET)' SYNTH_EFFORT='$(SYNTH_EFFORT)' \
  SYNTH_THREADS='$(SYNTH_THREADS)'

SYNTH_OUTPUTS = $(addprefix $(SYNTH_DIR)/, synth.log elab.log elab_behavioural.sv $(SYNTH_TOP).v \
  results.txt paths.txt endpoints.txt cells.txt memories.txt estimate.txt test.log)

# Synthesize, elaborate the RAM wrappers, run the line-rate test, report
# The test runs here on the same tree as the netlist, so that no log of an earlier run is judged.
define SYNTH_RUN
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@echo "synth: $(SYNTH_TOP) into $(SYNTH_DIR), log synth.log"
	@mkdir -p $(SYNTH_DIR)
	@rm -rf $(SYNTH_OUTPUTS) $(SYNTH_DIR)/test
	@$(SYNTH_ENV) gatesyn tools/synth.tcl > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 30 $(SYNTH_DIR)/synth.log; echo "synth: synthesis failed"; exit 1; }
	@echo "synth: elaborating RAM wrappers, log elab.log"
	@gatesyn elab --keep-hier --top $(SYNTH_TOP) -f $(SYNTH_FILE_LIST) \
	  -o $(SYNTH_DIR)/elab_behavioural.sv > $(SYNTH_DIR)/elab.log 2>&1 \
	  || { tail -n 30 $(SYNTH_DIR)/elab.log; echo "synth: elaboration failed"; exit 1; }
	@echo "synth: running $(SYNTH_TEST) for the peak queue occupancy, log test.log"
	@TESTS='$(SYNTH_TEST)' BUILD_DIR=$(abspath $(SYNTH_DIR))/test $(RUN_TESTS) \
	  > $(SYNTH_DIR)/test.log 2>&1 || true
	python3 tools/synth_report.py --dir $(SYNTH_DIR) --top $(SYNTH_TOP) --macro $(SYNTH_MACRO) \
	  --test $(SYNTH_TEST) --test-output $(SYNTH_DIR)/test.log \
	  --test-log $(SYNTH_DIR)/test/$(subst :,_,$(SYNTH_TEST)).log
endef
