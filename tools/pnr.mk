LAYPNR ?= laypnr

# LAYOUT
# Each unit of syn/pnr/units.mk is synthesized alone with gatesyn, and its netlist is placed
# and routed by OpenROAD-flow-scripts with laypnr as its OpenROAD.
PNR_DIR = $(BUILD)/pnr
PNR_CONFIG = syn/pnr/config.mk
PNR_SDC = syn/pnr/unit.sdc
PNR_CORES ?= 4
PNR_JOBS ?= 2
PNR_SYN_THREADS ?= 4
PNR_STATUS ?= $(PNR_DIR)/status.txt
PNR_RTL := $(shell grep -v '^+incdir' $(DESIGN_F))

pnr_syn = $(PNR_DIR)/$(1)/syn
pnr_netlist = $(call pnr_syn,$(1))/$(PNR_TOP_$(1)).v
pnr_flow = $(PNR_DIR)/$(1)/flow
pnr_results = $(call pnr_flow,$(1))/results/asap7/$(1)/base

define pnr_unit_rules
$(call pnr_netlist,$(1)): $(PNR_RTL) $(PNR_SDC) syn/pnr/units.mk tools/synth.tcl
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(call pnr_syn,$(1))
	mkdir -p $(call pnr_syn,$(1))
	cp $(DESIGN_F) $(call pnr_syn,$(1))/files.f
	start=$$$$(date +%s); \
	SYN_TOP=$(PNR_TOP_$(1)) SYN_FILES=$(DESIGN_F) SYN_SDC=$(PNR_SDC) SYN_OUT=$(call pnr_syn,$(1)) \
	  SYN_LIBS="$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)" SYN_THREADS=$(PNR_SYN_THREADS) SYN_RESET=$(SYN_RESET) \
	  SYN_BLACKBOX= SYN_STAGES=$(call pnr_syn,$(1))/stages \
	  $(GATESYN) tools/synth.tcl > $(call pnr_syn,$(1))/synth.log 2>&1; rc=$$$$?; \
	  echo "synthesis_s $$$$(( $$$$(date +%s) - start ))" > $(call pnr_syn,$(1))/time.txt; \
	  grep -h "FLOW-040" $(call pnr_syn,$(1))/synth.log; \
	  if [ $$$$rc -ne 0 ]; then tail -20 $(call pnr_syn,$(1))/synth.log; exit $$$$rc; fi

pnr-syn-$(1): $(call pnr_netlist,$(1))

pnr-$(1): $(call pnr_netlist,$(1))
	rm -rf $(call pnr_flow,$(1))
	mkdir -p $(call pnr_flow,$(1))
	start=$$$$(date +%s); \
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -C $(call pnr_flow,$(1)) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(call pnr_flow,$(1))) \
	  DESIGN_NAME=$(PNR_TOP_$(1)) DESIGN_NICKNAME=$(1) FLOW_VARIANT=base \
	  SYNTH_NETLIST_FILES=$(abspath $(call pnr_netlist,$(1))) \
	  OPENROAD_EXE=$$$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) finish \
	  > $(call pnr_flow,$(1))/flow.log 2>&1; rc=$$$$?; \
	  echo "layout_s $$$$(( $$$$(date +%s) - start ))" > $(call pnr_flow,$(1))/time.txt; \
	  if [ $$$$rc -ne 0 ]; then tail -30 $(call pnr_flow,$(1))/flow.log; fi; \
	  result=$$$$($(PYTHON) scripts/pnr_table.py --build $(PNR_DIR) --units $(1) --verdict 2>&1 | tail -1); \
	  echo "$(1) top=$(PNR_TOP_$(1)) netlist=$(abspath $(call pnr_netlist,$(1)))" \
	    "stages=$(abspath $(call pnr_syn,$(1)))/stages" \
	    "files=$(abspath $(call pnr_syn,$(1)))/files.f" \
	    "routed=$(abspath $(call pnr_results,$(1)))/6_final.v result=$$$$result" >> $(PNR_STATUS); \
	  exit $$$$rc
endef

$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_unit_rules,$(unit))))

# WIRING OF THE PARENTS
# Each parent is synthesized with all its children as black boxes and without port buffers,
# so a wire between two of its ports stays an assign. The check passes only a netlist of
# children, tie cells and wires, and the port budget check follows the crossings through it.
pnr_wiring = $(PNR_DIR)/wiring/$(1)

define pnr_parent_rules
$(call pnr_wiring,$(1))/check.txt: $(PNR_RTL) $(PNR_SDC) syn/pnr/units.mk tools/synth.tcl scripts/budget_check.py
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(call pnr_wiring,$(1))
	mkdir -p $(call pnr_wiring,$(1))
	SYN_TOP=$(1) SYN_FILES=$(DESIGN_F) SYN_SDC=$(PNR_SDC) SYN_OUT=$(call pnr_wiring,$(1)) \
	  SYN_LIBS="$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)" SYN_THREADS=1 SYN_RESET=$(SYN_RESET) \
	  SYN_BLACKBOX="$(PNR_CHILDREN_$(1))" SYN_PORT_BUFFERS=none \
	  $(GATESYN) tools/synth.tcl > $(call pnr_wiring,$(1))/synth.log 2>&1 || \
	  { tail -20 $(call pnr_wiring,$(1))/synth.log; exit 1; }
	$(PYTHON) scripts/budget_check.py --build $(PNR_DIR) --units syn/pnr/units.mk --wiring $(1) > $$@.part; \
	  rc=$$$$?; cat $$@.part; [ $$$$rc -eq 0 ] && mv $$@.part $$@

pnr-wiring-$(1): $(call pnr_wiring,$(1))/check.txt
endef

$(foreach parent,$(PNR_PARENTS),$(eval $(call pnr_parent_rules,$(parent))))

pnr-wiring: $(addprefix pnr-wiring-,$(PNR_PARENTS))

.PHONY: pnr pnr-table pnr-wiring $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-syn-,$(PNR_UNITS)) \
  $(addprefix pnr-wiring-,$(PNR_PARENTS))

# Every unit runs even if one fails, two at a time, and the table then judges them all.
pnr:
	@start=$$(date +%s); rc=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || rc=1; \
	echo "total_s $$(( $$(date +%s) - start ))" > $(PNR_DIR)/time.txt; \
	$(PYTHON) scripts/pnr_table.py --build $(PNR_DIR) --units "$(PNR_UNITS)" | tee $(PNR_DIR)/table.md; \
	exit $$(( rc | $${PIPESTATUS[0]} ))

pnr-table:
	$(PYTHON) scripts/pnr_table.py --build $(PNR_DIR) --units "$(PNR_UNITS)"
