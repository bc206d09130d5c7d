BUILD ?= build
SEEDS ?= 1 2
JOBS ?= $(shell nproc)

DESIGN_TOP ?= dgn_top
DESIGN_F ?= rtl/dgn_top.f
MACRO_MODELS_F := rtl/sim_macros.f
MACROS := fakeregfile_128x64 fakeregfile_32x46
LINT_WAIVERS := rtl/lint_waivers.vlt

VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3

export TMPDIR := /tmp
SHELL := /bin/bash

.PHONY: help lint lint-verilator lint-slang lint-tables test unit-tests top-tests elab synth clean

help:
	@echo "make lint       Verilator -Wall and slang on $(DESIGN_F), check of the code tables"
	@echo "make test       every unit and top-level test, in the simulator and in Verilator"
	@echo "make elab       synthesis lint of $(DESIGN_TOP): no latch, loop, undriven or multiply driven net"
	@echo "make synth      $(DESIGN_TOP) at the ASAP7 slow corner, timing and storage count"
	@echo "make test-NAME  one test (NAME from UNIT_TESTS or TOP_TESTS); sim-NAME or vl-NAME for one simulator"
	@echo "Unit tests: $(UNIT_TESTS)"
	@echo "Top tests:  $(TOP_TESTS)"

# LINT
lint: lint-verilator lint-slang lint-tables

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(DESIGN_F) -f $(MACRO_MODELS_F) \
	  --top-module $(DESIGN_TOP)

lint-slang:
	$(SLANG) -f $(DESIGN_F) -f $(MACRO_MODELS_F) --top $(DESIGN_TOP) --error-limit 50

lint-tables:
	$(PYTHON) scripts/gen_base_matrices.py --check

# TESTS
# A test NAME is added to UNIT_TESTS or TOP_TESTS with these variables:
#   NAME_FILES  file list(s), paths from the repository root
#   NAME_TOP    top module of the testbench
#   NAME_C      C files compiled in over DPI-C (optional)
#   NAME_SEEDS  seeds (optional, default SEEDS)
#   NAME_DUT    instance path of the design for a random start state in the simulator (optional)
#   NAME_PASS   pattern (grep -E) of the line that a passing run prints (optional, default ^PASS)
#   NAME_ARGS   plusargs for both simulators (optional)
# A run passes when the simulator exits 0 and its log holds a line that matches NAME_PASS.
UNIT_TESTS :=
TOP_TESTS :=

UNIT_TESTS += ram
ram_FILES := dv/unit/ram/tb_ram.f
ram_TOP := tb_ram
ram_SEEDS := 1 2 3

test: unit-tests top-tests

unit-tests: $(addprefix test-,$(UNIT_TESTS))

top-tests: $(addprefix test-,$(TOP_TESTS))

test_seeds = $(if $($(1)_SEEDS),$($(1)_SEEDS),$(SEEDS))
test_pass = '$(if $($(1)_PASS),$($(1)_PASS),^PASS)'


# Verilator runs every testbench too, because coverage is measured there.
VL_TB_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique -Wno-lint -Wno-style -Wno-fatal -j $(JOBS) \
  -CFLAGS -O1

define vl_run
	@test -n "$($(1)_FILES)" -a -n "$($(1)_TOP)" || \
	  { echo "test $(1): NAME_FILES and NAME_TOP must be set"; exit 1; }
	@rm -rf $(BUILD)/vl/$(1) && mkdir -p $(BUILD)/vl/$(1)
	$(VERILATOR) $(VL_TB_FLAGS) $(addprefix -f ,$($(1)_FILES)) $($(1)_C) \
	  --top-module $($(1)_TOP) -Mdir $(BUILD)/vl/$(1) -o V$(1) > $(BUILD)/vl/$(1)/build.log 2>&1 || \
	  { tail -40 $(BUILD)/vl/$(1)/build.log; echo "FAIL $(1): Verilator build"; exit 1; }
	@for seed in $(call test_seeds,$(1)); do \
	  log=$(BUILD)/vl/$(1)/seed$$seed.log; \
	  $(BUILD)/vl/$(1)/V$(1) +verilator+seed+$$seed +verilator+rand+reset+2 $($(1)_ARGS) \
	    > $$log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -Eq $(call test_pass,$(1)) $$log; then \
	    tail -40 $$log; echo "FAIL $(1) Verilator seed $$seed (exit $$rc)"; exit 1; \
	  fi; \
	  echo "pass $(1) Verilator seed $$seed"; \
	done
endef

define test_rules
.PHONY: test-$(1) sim-$(1) vl-$(1)
test-$(1): sim-$(1) vl-$(1)
sim-$(1):
	$$(call sim_run,$(1))
vl-$(1):
	$$(call vl_run,$(1))
endef

include tools/tools.mk

$(foreach t,$(UNIT_TESTS) $(TOP_TESTS),$(eval $(call test_rules,$(t))))

clean:
	rm -rf $(BUILD)
