POPPY ?= poppy
GATESYN ?= gatesyn

# Simulator command of the formal mutant runs
FORMAL_SIM_CMD = $(POPPY) sim -f {files} --top {top} --seed {seed}

# SIMULATION
# One run per seed, of the seeds given or else the test's. Poppy exits 1 on $error, $fatal or a
# failed assertion.
define sim_run
	@test -n "$($(1)_FILES)" -a -n "$($(1)_TOP)" || \
	  { echo "test $(1): NAME_FILES and NAME_TOP must be set"; exit 1; }
	@mkdir -p $(BUILD)/sim/$(1)
	@for seed in $(if $(2),$(2),$(call test_seeds,$(1))); do \
	  log=$(BUILD)/sim/$(1)/seed$$seed.log; \
	  echo "$(POPPY) sim $(addprefix -f ,$($(1)_FILES)) $($(1)_C) --top $($(1)_TOP) --seed $$seed"; \
	  $(POPPY) sim $(addprefix -f ,$($(1)_FILES)) $($(1)_C) --top $($(1)_TOP) --seed $$seed \
	    $(if $($(1)_DUT),--two-state=random:$$seed --two-state-module $($(1)_DUT)) $($(1)_ARGS) \
	    > $$log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -Eq $(call test_pass,$(1)) $$log; then \
	    tail -40 $$log; echo "FAIL $(1) simulator seed $$seed (exit $$rc)"; exit 1; \
	  fi; \
	  echo "pass $(1) simulator seed $$seed"; \
	done
endef

# SYNTHESIS LINT
# Macro models are trusted (--ours) and kept as black boxes.
ELAB_LOG := $(BUILD)/elab/$(DESIGN_TOP).log

elab:
	@mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(DESIGN_TOP) --rules chip --no-latches \
	  $(foreach f,$(shell cat $(MACRO_MODELS_F)),--ours $(f)) \
	  $(addprefix --blackbox ,$(MACROS)) -f $(DESIGN_F) 2>&1 | tee $(ELAB_LOG); \
	  exit $${PIPESTATUS[0]}

# SYNTHESIS
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELL_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACRO_LIBS = $(foreach m,$(MACROS),$(ASAP7_LIB_DIR)/$(m).lib)
SYN_DIR = $(BUILD)/syn
SYN_SDC ?= syn/$(DESIGN_TOP).sdc
SYN_THREADS ?= $(JOBS)
SYN_RESET ?= rst_ni
# Units of the top kept as modules for the area of each unit
SYN_KEEP ?= dgn_regs dgn_code_table dgn_job_engine dgn_axi_mgr dgn_bf_decoder dgn_result_writer \
  dgn_encoder dgn_ms_decoder

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_DIR)
	SYN_TOP=$(DESIGN_TOP) SYN_FILES=$(DESIGN_F) SYN_SDC=$(SYN_SDC) SYN_OUT=$(SYN_DIR) \
	  SYN_LIBS="$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)" SYN_THREADS=$(SYN_THREADS) SYN_RESET=$(SYN_RESET) \
	  SYN_KEEP="$(SYN_KEEP)" $(GATESYN) tools/synth.tcl 2>&1 | tee $(SYN_DIR)/synth.log; exit $${PIPESTATUS[0]}
	$(PYTHON) scripts/storage_count.py --netlist $(SYN_DIR)/$(DESIGN_TOP).v --top $(DESIGN_TOP) \
	  --lib $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) \
	  --limit 768000 --units | tee $(SYN_DIR)/storage.txt; exit $${PIPESTATUS[0]}
