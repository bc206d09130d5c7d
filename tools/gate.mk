EQCHECK ?= eqcheck

# GATE-LEVEL SIMULATION
# The netlist of `make synth` runs in poppy from X, in four states, with the ASAP7 cell models
# and the register file models of rtl/macros/sim. Specify blocks are off (-nospecify), so the
# cells switch without delay.
GATE_NETLIST ?= $(SYN_DIR)/$(DESIGN_TOP).v
GATE_DIR = $(BUILD)/gate
GATE_SEEDS ?= 1 2
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(GATE_CELL_DIR)/asap7sc7p5t_AO_RVT_TT_201020.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_OA_RVT_TT_201020.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
  $(GATE_CELL_DIR)/empty.v
GATE_SIM = $(POPPY) sim -nospecify --timescale 1ns/10ps -f dv/gate/gate_rtl.f $(GATE_CELLS)
GATE_MIX_C = $(top_gate_mix_C)
# Output whose flop loses its reset in the planted copy
GATE_PLANT_MODULE ?= dgn_regs
GATE_PLANT_PORT ?= irq_o

.PHONY: gate-sim gate-netlist-check gate-reset-x gate-mix pnr-equiv

gate-netlist-check:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST): run make synth first"; exit 1; }
	@newer=$$(find rtl -name '*.sv*' -newer $(GATE_NETLIST) | head -3); \
	  test -z "$$newer" || { echo "the RTL is newer than $(GATE_NETLIST) ($$newer): run make synth"; exit 1; }
	@mkdir -p $(GATE_DIR)

# Reset from X on the netlist must pass, and on a copy whose flop behind one output has no reset
# it must fail on that output.
gate-reset-x: gate-netlist-check
	@start=$$(date +%s); \
	$(GATE_SIM) $(GATE_NETLIST) dv/gate/tb_reset_x.sv --top tb_reset_x --seed 1 \
	  > $(GATE_DIR)/reset_x.log 2>&1; rc=$$?; \
	if [ $$rc -ne 0 ] || ! grep -q '^PASS tb_reset_x' $(GATE_DIR)/reset_x.log; then \
	  tail -20 $(GATE_DIR)/reset_x.log; echo "FAIL gate-reset-x (exit $$rc)"; exit 1; \
	fi; \
	grep '^tb:' $(GATE_DIR)/reset_x.log; \
	echo "pass gate-reset-x, $$(( $$(date +%s) - start )) s"
	@$(PYTHON) scripts/netlist_drop_reset.py --netlist $(GATE_NETLIST) --module $(GATE_PLANT_MODULE) \
	  --port $(GATE_PLANT_PORT) --out $(GATE_DIR)/planted_reset.v
	@start=$$(date +%s); \
	$(GATE_SIM) $(GATE_DIR)/planted_reset.v dv/gate/tb_reset_x.sv --top tb_reset_x --seed 1 \
	  > $(GATE_DIR)/reset_x_planted.log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] || ! grep -q "tb: $(GATE_PLANT_PORT) is x" $(GATE_DIR)/reset_x_planted.log; then \
	  tail -20 $(GATE_DIR)/reset_x_planted.log; \
	  echo "FAIL gate-reset-x: the copy without the reset of $(GATE_PLANT_PORT) passed (exit $$rc)"; exit 1; \
	fi; \
	echo "pass gate-reset-x planted copy: $$(grep -c 'ERROR: .*$(GATE_PLANT_PORT) is x' $(GATE_DIR)/reset_x_planted.log)" \
	  "checks saw $(GATE_PLANT_PORT) unknown, $$(( $$(date +%s) - start )) s"

gate-mix: gate-netlist-check
	@for seed in $(GATE_SEEDS); do \
	  log=$(GATE_DIR)/gate_mix.seed$$seed.log; start=$$(date +%s); \
	  $(GATE_SIM) -D GATE_LEVEL $(GATE_NETLIST) -f dv/tb/tb_files.f $(GATE_MIX_C) --top tb_top \
	    --seed $$seed +TEST=test_gate_mix > $$log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -q '^PASS test_gate_mix$$' $$log; then \
	    tail -20 $$log; echo "FAIL gate-mix seed $$seed (exit $$rc)"; exit 1; \
	  fi; \
	  grep '^tb: .*\(jobs\|cycle\)' $$log; \
	  echo "pass gate-mix seed $$seed, $$(( $$(date +%s) - start )) s"; \
	done

gate-sim: gate-reset-x gate-mix

# EQUIVALENCE OF THE ROUTED UNITS
# Every unit of the layout status file is proved against its RTL by eqcheck, with the macros
# compared at their pins. Only exit 0 passes.
PNR_STATUS ?= $(BUILD)/pnr/status.txt
PNR_EQUIV_DIR = $(BUILD)/pnr-equiv
PNR_EQUIV_BUDGET ?= 3600
PNR_EQUIV_THREADS ?= 2
PNR_EQUIV_UNITS ?=
# Folder of the RTL that the layout was built from, the repository itself by default
PNR_EQUIV_RTL ?= .

pnr-equiv:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_EQUIV_DIR)
	$(PYTHON) tools/pnr_equiv.py --status $(PNR_STATUS) --work $(PNR_EQUIV_DIR) --files $(DESIGN_F) \
	  --rtl-root $(PNR_EQUIV_RTL) \
	  --libs $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) --macros $(MACROS) --clock clk_i \
	  --budget $(PNR_EQUIV_BUDGET) --threads $(PNR_EQUIV_THREADS) --gatesyn $(GATESYN) --eqcheck $(EQCHECK) \
	  $(if $(PNR_EQUIV_UNITS),--units $(PNR_EQUIV_UNITS))
