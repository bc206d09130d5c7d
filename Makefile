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

.PHONY: help ci coverage formal lint lint-verilator lint-slang lint-tables lint-exclusions test unit-tests top-tests elab synth pnr clean

help:
	@echo "make ci         everything CI runs: lint, test, elab, coverage and formal, then the mutants"
	@echo "make lint       Verilator -Wall and slang on $(DESIGN_F), check of the code tables"
	@echo "make coverage   line and branch coverage of rtl/ and its cover points in Verilator, over every test"
	@echo "make formal     unbounded proofs of the burst splitter, FIFO, job table, job engine, result writer,"
	@echo "               code table, layer sequencer, min-sum response and XOR fetch checks"
	@echo "make test       every model check, unit and top-level test in the simulator"
	@echo "make elab       synthesis lint of $(DESIGN_TOP): no latch, loop, undriven or multiply driven net"
	@echo "make synth      $(DESIGN_TOP) at the ASAP7 slow corner, timing and storage count"
	@echo "make pnr        layout of every unit of syn/pnr/units.mk at 2.5 ns, then the table (outside CI)"
	@echo "make pnr-wiring each parent of syn/pnr/units.mk with its children as black boxes, which it must only wire"
	@echo "make pnr-budget port budgets of unit.sdc at both ends of every crossing between units, on the"
	@echo "               netlists of make pnr-syn-<unit> and make pnr-wiring in PNR_DIR=$(PNR_DIR) (outside CI)"
	@echo "make gate-sim   reset from X and the job mix on the netlist of make synth (outside CI)"
	@echo "make pnr-equiv  every routed unit of the layout status file against its RTL (outside CI)"
	@echo "make ms-trace   the parity chain alone, iteration by iteration, under each saturation rule"
	@echo "               of the study (MS_RULE for one; outside CI)"
	@echo "make soft-target  bit-exact model against BP at FER 1e-2, 3,000 frames a point; fails on a"
	@echo "               gap above 0.25 dB or a crossing not bracketed (MS_WORKERS workers; outside CI)"
	@echo "make ms-candidates  soft-path target and gain and offset window of each rule; fails only"
	@echo "               when the built rule limit15 misses (outside CI)"
	@echo "make pp-floor   post-processor against further iterations on frames with a parity-chain"
	@echo "               pattern or the smallest failure sets of the plain stage (outside CI)"
	@echo "make est-track  read-threshold estimate on a drifted channel, few frames (part of make test);"
	@echo "               est-track-full runs 1,000 frames a point (outside CI)"
	@echo "make test-NAME  one test (NAME from UNIT_TESTS or TOP_TESTS); sim-NAME or vl-NAME for one simulator"
	@echo "               sim-NAME.seedN one seed in the simulator"
	@echo "Unit tests: $(UNIT_TESTS)"
	@echo "Top tests:  $(TOP_TESTS)"

# CI
# Lint, the simulator's tests, synthesis lint and the coverage runs in Verilator go side by side,
# then the mutants, which run their own copies. Coverage is named first so that the long
# Verilator build of the top-level testbench starts at once.
CI_JOBS ?= $(JOBS)

ci:
	$(MAKE) -j$(CI_JOBS) VL_JOBS=2 coverage formal elab lint test
	$(MAKE) mutants MUTANT_FLAGS="--no-baseline --jobs $(CI_JOBS)"

# LINT
lint: lint-verilator lint-slang lint-tables lint-exclusions

lint-verilator:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(DESIGN_F) -f $(MACRO_MODELS_F) \
	  --top-module $(DESIGN_TOP)

lint-slang:
	$(SLANG) -f $(DESIGN_F) -f $(MACRO_MODELS_F) --top $(DESIGN_TOP) --error-limit 50

lint-tables:
	$(PYTHON) scripts/gen_base_matrices.py --check

# Every coverage exclusion still names the text on its line, found here before
# the coverage runs.
lint-exclusions:
	$(PYTHON) scripts/coverage_report.py --check-exclusions --exclusions $(COV_EXCLUSIONS)

# TESTS
# A test NAME is added to UNIT_TESTS or TOP_TESTS with these variables:
#   NAME_FILES  file list(s), paths from the repository root
#   NAME_TOP    top module of the testbench
#   NAME_C      C files compiled in over DPI-C (optional)
#   NAME_SEEDS  seeds (optional, default SEEDS)
#   NAME_DUT    instance path of the design for a random start state in the simulator (optional)
#   NAME_PASS   pattern (grep -E) of the line that a passing run prints (optional, default ^PASS)
#   NAME_ARGS   plusargs for both simulators (optional)
#   NAME_DEPS   files the run needs made first (optional)
#   NAME_VLKEY  tests with the same key share one Verilator build (optional)
# A run passes when the simulator exits 0 and its log holds a line that matches NAME_PASS.
UNIT_TESTS :=
TOP_TESTS :=

UNIT_TESTS += ram
ram_FILES := dv/unit/ram/tb_ram.f
ram_TOP := tb_ram
ram_SEEDS := 1 2 3

UNIT_TESTS += regs_ct
regs_ct_FILES := dv/unit/regs_ct/tb_regs_ct.f
regs_ct_TOP := tb_regs_ct
regs_ct_PASS := ^1 passed, 0 failed
regs_ct_DUT := dgn_regs

UNIT_TESTS += job_engine
job_engine_FILES := dv/unit/job_engine/tb_job_engine.f
job_engine_TOP := tb_job_engine
job_engine_SEEDS := 1 2 3
job_engine_DUT := dgn_job_engine

UNIT_TESTS += axi_mgr
axi_mgr_FILES := dv/unit/axi_mgr/tb_axi_mgr.f
axi_mgr_TOP := tb_axi_mgr
axi_mgr_DUT := dgn_axi_mgr

UNIT_TESTS += bf_decoder bf_decoder_reset
bf_decoder_FILES := dv/unit/bf_decoder/tb_bf_decoder.f
bf_decoder_TOP := tb_bf_decoder
bf_decoder_C := dv/model/dgn_model.c dv/unit/bf_decoder/tb_bf_decoder_dpi.c
bf_decoder_DUT := dgn_bf_decoder
bf_decoder_SEEDS := 1 2 3
bf_decoder_ARGS := +test=all +random=20
bf_decoder_VLKEY := bf_decoder
bf_decoder_reset_VLKEY := bf_decoder
bf_decoder_reset_FILES := $(bf_decoder_FILES)
bf_decoder_reset_TOP := tb_bf_decoder
bf_decoder_reset_C := $(bf_decoder_C)
bf_decoder_reset_DUT := dgn_bf_decoder
bf_decoder_reset_ARGS := +test=reset

# Min-sum decoder behind the AXI manager against the C model. +report runs the cycle table.
UNIT_TESTS += ms_decoder
ms_decoder_FILES := dv/unit/ms_decoder/tb_ms_decoder.f
ms_decoder_TOP := tb_ms_decoder
ms_decoder_C := dv/model/dgn_ms_model.c dv/model/dgn_model.c dv/model/dgn_channel.c \
  dv/model/pp_cases.c dv/unit/ms_decoder/tb_ms_decoder_dpi.c
ms_decoder_DUT := dgn_ms_decoder
ms_decoder_SEEDS := 1 2
ms_decoder_ARGS := +test=all +random=60
ms_decoder_PASS := ^PASS tb_ms_decoder$$

# Release bound of stages that fail at cap 20, on the same build
UNIT_TESTS += ms_decoder_cap20
ms_decoder_cap20_FILES := $(ms_decoder_FILES)
ms_decoder_cap20_TOP := tb_ms_decoder
ms_decoder_cap20_C := $(ms_decoder_C)
ms_decoder_cap20_DUT := dgn_ms_decoder
ms_decoder_cap20_SEEDS := 1 2
ms_decoder_cap20_ARGS := +test=release +cap=20
ms_decoder_cap20_PASS := $(ms_decoder_PASS)
ms_decoder_cap20_VLKEY := ms_decoder

UNIT_TESTS += ms_datapath
ms_datapath_FILES := dv/unit/ms_datapath/tb_ms_datapath.f
ms_datapath_TOP := tb_ms_datapath
ms_datapath_DUT := dgn_ms_datapath
ms_datapath_SEEDS := 1 2 3

UNIT_TESTS += layer_seq layer_seq_w8
layer_seq_FILES := dv/unit/layer_seq/tb_layer_seq.f
layer_seq_TOP := tb_layer_seq
layer_seq_DUT := dgn_layer_seq
layer_seq_w8_FILES := dv/unit/layer_seq/tb_layer_seq_w8.f
layer_seq_w8_TOP := tb_layer_seq
layer_seq_w8_DUT := dgn_layer_seq

# The formal properties again, as concurrent assertions under random stimulus
UNIT_TESTS += formal_sva
formal_sva_FILES := formal/formal_sim.f
formal_sva_TOP := formal_sim_tb

# Top-level tests share one testbench and one Verilator build.
TOP_TEST_NAMES := smoke encode decode geometry erased abort slot axi_err cq_full reg_midjob ct_ram \
  crc_mismatch reset bad_desc throughput random spec ms_hard ms_soft escalate ms_layer_share \
  ms_erased ms_abort ms_slot ms_short ms_reset ms_random throughput_soft ct_window_wait gate_mix \
  est_sweep est_past_level est_clean est_one est_errors est_err_after_halt est_geometry est_mix \
  est_throughput xor_stripe xor_mismatch xor_sizes xor_errors xor_abort xor_bad xor_reorder ms_wait \
  xor_random xor_reset pp_rescue pp_fail pp_off pp_limits pp_one_row pp_errors pp_random pp_reset pp_bound \
  pp_escalate ms_chain pp_error_stats enc_latency enc_contend

define top_test
TOP_TESTS += top_$(1)
top_$(1)_FILES := dv/tb/tb_top.f
top_$(1)_TOP := tb_top
top_$(1)_C := dv/model/dgn_model.c dv/model/dgn_tlm.c dv/model/dgn_dpi.c dv/model/dgn_channel.c \
  dv/model/dgn_ms_model.c dv/model/pp_cases.c
top_$(1)_SEEDS := 1 2
top_$(1)_DUT := dgn_top
top_$(1)_ARGS := +TEST=test_$(1)
top_$(1)_PASS := ^PASS test_$(1)$$$$
top_$(1)_VLKEY := tb_top
endef
$(foreach t,$(TOP_TEST_NAMES),$(eval $(call top_test,$(t))))

# The CRC vectors come from Python's zlib, never from the design.
CRC_VECTORS := $(BUILD)/gen/crc_vectors.svh
$(CRC_VECTORS): dv/unit/dpath/crc_vectors.py
	@mkdir -p $(dir $@)
	$(PYTHON) $< $@
	echo "+incdir+$(dir $@)" > $(BUILD)/gen/crc_vectors.f

UNIT_TESTS += crc32
crc32_FILES := dv/unit/dpath/tb_crc32.f $(BUILD)/gen/crc_vectors.f
crc32_TOP := tb_crc32
crc32_DEPS := $(CRC_VECTORS)
crc32_PASS := ^1 passed, 0 failed

UNIT_TESTS += rate_match
rate_match_FILES := dv/unit/dpath/tb_rate_match.f
rate_match_TOP := tb_rate_match
rate_match_PASS := ^1 passed, 0 failed

UNIT_TESTS += encoder
encoder_FILES := dv/unit/dpath/tb_encoder.f
encoder_TOP := tb_encoder
encoder_PASS := ^1 passed, 0 failed
encoder_DUT := dgn_encoder

UNIT_TESTS += estimator
estimator_FILES := dv/unit/dpath/tb_estimator.f
estimator_TOP := tb_estimator
estimator_PASS := ^1 passed, 0 failed
estimator_DUT := dgn_estimator

UNIT_TESTS += result_writer
result_writer_FILES := dv/unit/dpath/tb_result_writer.f
result_writer_TOP := tb_result_writer
result_writer_PASS := ^1 passed, 0 failed
result_writer_DUT := dgn_result_writer

test: model-tests unit-tests top-tests known-issues

# MODEL AND HEADER CHECKS
CC ?= cc
MODEL_DIR := dv/model
MODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra -Werror -I$(MODEL_DIR)
BP_TABLE_FRAMES ?= 2
MODEL_FRAMES ?= 40
BP_AGREE_FRAMES ?= 40

.PHONY: model-tests test-model test-bp test-reg-header bp-table test-ms-model ms-sweep soft-target \
  ms-trace ms-candidates \
  est-track est-track-full test-xor-model pp-track pp-cases pp-floor

model-tests: test-model test-bp test-ms-model test-reg-header est-track test-xor-model

# Encoder and decoder model self-test, then an independent check of its codewords and CRCs
test-model:
	@mkdir -p $(BUILD)/model
	$(CC) $(MODEL_CFLAGS) -o $(BUILD)/model/model_selftest $(MODEL_DIR)/model_selftest.c \
	  $(MODEL_DIR)/dgn_model.c $(MODEL_DIR)/dgn_tlm.c $(MODEL_DIR)/dgn_ms_model.c -lm
	$(BUILD)/model/model_selftest --frames $(MODEL_FRAMES) --dump $(BUILD)/model/encoder_cases.jsonl
	$(PYTHON) $(MODEL_DIR)/check_encoder.py $(BUILD)/model/encoder_cases.jsonl

# XOR jobs: the model's XOR and CRC against a bytewise XOR and a bitwise CRC, then the
# transaction-level rules
XOR_SRC := $(MODEL_DIR)/xor_selftest.c $(MODEL_DIR)/dgn_model.c $(MODEL_DIR)/dgn_tlm.c \
  $(MODEL_DIR)/dgn_ms_model.c

$(BUILD)/model/xor_selftest: $(XOR_SRC) $(wildcard $(MODEL_DIR)/*.h)
	@mkdir -p $(dir $@)
	$(CC) $(MODEL_CFLAGS) -o $@ $(XOR_SRC) -lm

test-xor-model: $(BUILD)/model/xor_selftest
	$<

# The two floating-point BP decoders must agree before either is trusted.
BP_SRC := $(MODEL_DIR)/bp_selftest.c $(MODEL_DIR)/dgn_bp.c $(MODEL_DIR)/dgn_channel.c $(MODEL_DIR)/dgn_model.c

$(BUILD)/model/bp_selftest: $(BP_SRC) $(wildcard $(MODEL_DIR)/*.h)
	@mkdir -p $(dir $@)
	$(CC) $(MODEL_CFLAGS) -o $@ $(BP_SRC) -lm

test-bp: $(BUILD)/model/bp_selftest
	$< $(BP_TABLE_FRAMES) $(BP_AGREE_FRAMES)

# Full frame-error table of the README, outside CI
bp-table: $(BUILD)/model/bp_selftest
	$< 40 150

# Bit-exact min-sum model, with a short comparison against BP
MS_SRC := $(MODEL_DIR)/dgn_ms_model.c $(MODEL_DIR)/dgn_bp.c $(MODEL_DIR)/dgn_channel.c $(MODEL_DIR)/dgn_model.c

$(BUILD)/model/ms_selftest: $(MODEL_DIR)/ms_selftest.c $(MS_SRC) $(wildcard $(MODEL_DIR)/*.h)
	@mkdir -p $(dir $@)
	$(CC) $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/ms_selftest.c $(MS_SRC) -lm

$(BUILD)/model/ms_sweep: $(MODEL_DIR)/ms_sweep.c $(MODEL_DIR)/workers.c $(MS_SRC) $(wildcard $(MODEL_DIR)/*.h)
	@mkdir -p $(dir $@)
	$(CC) $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/ms_sweep.c $(MODEL_DIR)/workers.c $(MS_SRC) -lm

PP_SRC := $(MODEL_DIR)/pp_track.c $(MODEL_DIR)/pp_cases.c $(MODEL_DIR)/workers.c $(MS_SRC)
PP_CASES := dv/tests/cases/pp_frames.txt

$(BUILD)/model/pp_track: $(PP_SRC) $(wildcard $(MODEL_DIR)/*.h)
	@mkdir -p $(dir $@)
	$(CC) $(MODEL_CFLAGS) -o $@ $(PP_SRC) -lm

test-ms-model: $(BUILD)/model/ms_selftest $(BUILD)/model/ms_sweep $(BUILD)/model/pp_track
	$(BUILD)/model/ms_selftest
	$(BUILD)/model/ms_sweep check
	$(BUILD)/model/pp_track check-cases $(PP_CASES)

# Precision sweep and soft-path target of the README, outside CI, on MS_WORKERS cores. The
# target run fails when the built decoder misses 0.25 dB or a curve does not cross FER 1e-2
# between its points.
MS_SWEEP_FRAMES ?= 200
MS_WORKERS ?= $(JOBS)

ms-sweep: $(BUILD)/model/ms_sweep
	MS_WORKERS=$(MS_WORKERS) $< sweep $(MS_SWEEP_FRAMES)

soft-target: $(BUILD)/model/ms_sweep
	MS_WORKERS=$(MS_WORKERS) $< target 3000

# Post-processor against further iterations at the points of pp_track.c (outside CI, four
# workers), and the frames of the top-level post-processor tests. PP_TRACK_POINT, for
# example "1 0.0035 10", takes one point as stage, raw BER or sigma, and cap, and
# PP_FRAMES_MAX bounds the frames of a point.
PP_WORKERS ?= 4
PP_TRACK_POINT ?=
PP_FRAMES_MAX ?= 40000

pp-track: $(BUILD)/model/pp_track
	PP_WORKERS=$(PP_WORKERS) PP_FRAMES_MAX=$(PP_FRAMES_MAX) $< track $(PP_TRACK_POINT)

pp-cases: $(BUILD)/model/pp_track
	PP_WORKERS=$(PP_WORKERS) $< cases $(PP_CASES)
	$< check-cases $(PP_CASES)

# Post-processor against further iterations on frames that carry a small pattern, at the
# reset caps (outside CI, two workers). PP_FLOOR_FRAMES gives the frames of the five phases:
# failures collected at raw BER 0.004 and at sigma 0.48, chain frames, frames of the
# collected sets, and chain frames at the last cap at which the chain still stalls.
PP_FLOOR_SRC := $(MODEL_DIR)/pp_floor.c $(MODEL_DIR)/pp_cases.c $(MODEL_DIR)/workers.c $(MS_SRC)
PP_FLOOR_FRAMES ?= 6000 3000 4000 8000 4000
PP_FLOOR_WORKERS ?= 2
MS_RULE ?=

$(BUILD)/model/pp_floor: $(PP_FLOOR_SRC) $(wildcard $(MODEL_DIR)/*.h)
	@mkdir -p $(dir $@)
	$(CC) $(MODEL_CFLAGS) -o $@ $(PP_FLOOR_SRC) -lm

# Saturation trace: the parity chain alone, iteration by iteration, under each candidate rule
# (MS_RULE for one), with MS_TRACE_WATCH="COLUMN BIT" printing every update of one bit
MS_TRACE_LANE ?= 0
MS_TRACE_CAP ?= 30
MS_TRACE_WATCH ?=

ms-trace: $(BUILD)/model/pp_floor
	$< trace $(MS_TRACE_LANE) $(MS_TRACE_CAP) $(if $(MS_RULE),$(MS_RULE),all) $(MS_TRACE_WATCH)

# The soft-path target and the gain and offset window of each candidate rule. Only a miss of
# the built rule (limit15) fails the run.
MS_CANDIDATES ?= clip wide hold limit15 limit13 limit11 limit9

ms-candidates: $(BUILD)/model/ms_sweep
	MS_WORKERS=$(MS_WORKERS) $< candidates 3000 $(MS_SWEEP_FRAMES) $(MS_CANDIDATES)

pp-floor: $(BUILD)/model/pp_floor
	PP_WORKERS=$(PP_FLOOR_WORKERS) PP_FLOOR_RULE=$(MS_RULE) PP_FLOOR_FRAMES="$(PP_FLOOR_FRAMES)" $<

# Read-threshold estimate on a channel whose levels drifted, against the exact best threshold.
# CI runs a few frames a point; est-track-full runs the figures of the README.
EST_SRC := $(MODEL_DIR)/est_track.c $(MODEL_DIR)/dgn_channel.c $(MODEL_DIR)/dgn_model.c
EST_TRACK_FRAMES ?= 1000

$(BUILD)/model/est_track: $(EST_SRC) $(wildcard $(MODEL_DIR)/*.h)
	@mkdir -p $(dir $@)
	$(CC) $(MODEL_CFLAGS) -o $@ $(EST_SRC) -lm

est-track: $(BUILD)/model/est_track
	$< check

est-track-full: $(BUILD)/model/est_track
	$< sweep $(EST_TRACK_FRAMES)

test-reg-header:
	$(PYTHON) scripts/check_reg_header.py --build-dir $(BUILD)/reg_header

# The test target runs every test in the simulator. The coverage target runs the same tests and
# seeds in Verilator, and test-NAME runs one test in both.
unit-tests: $(addprefix sim-,$(UNIT_TESTS))

# Tests that fail and stay in the suite as known issues (README). They run with every
# test target, and their failure is printed but does not fail it. None at present.
KNOWN_ISSUE_TESTS :=

top-tests: $(addprefix sim-,$(filter-out $(KNOWN_ISSUE_TESTS),$(TOP_TESTS)))

.PHONY: known-issues
known-issues:
	@for t in $(KNOWN_ISSUE_TESTS); do \
	  if $(MAKE) --no-print-directory sim-$$t; then echo "known issue $$t: passed"; \
	  else echo "known issue $$t: FAILED, listed in the README"; fi; \
	done

test_seeds = $(if $($(1)_SEEDS),$($(1)_SEEDS),$(SEEDS))
test_pass = '$(if $($(1)_PASS),$($(1)_PASS),^PASS)'


# Verilator runs every testbench too, because coverage is measured there.
# Smaller C++ files let the long top-level build compile on every core.
VL_TB_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique -Wno-lint -Wno-style -Wno-fatal \
  --output-split 5000 -CFLAGS -O1

# Compile jobs of one build. CI lowers VL_JOBS for the unit testbenches and runs their builds
# at low priority, because the top-level build is the longest step and they run beside it.
VL_JOBS ?= $(JOBS)
vl_jobs = $(if $(filter tb_top,$(1)),-j $(JOBS),-j $(VL_JOBS))
vl_nice = $(if $(filter tb_top,$(1))$(filter $(JOBS),$(VL_JOBS)),,nice -n 10)

# Tests that name the same VLKEY share one Verilator build.
vl_key = $(if $($(1)_VLKEY),$($(1)_VLKEY),$(1))

define vl_build
	@test -n "$($(1)_FILES)" -a -n "$($(1)_TOP)" || \
	  { echo "test $(1): NAME_FILES and NAME_TOP must be set"; exit 1; }
	@rm -rf $(BUILD)/vl/$(2) && mkdir -p $(BUILD)/vl/$(2)
	$(call vl_nice,$(2)) $(VERILATOR) $(VL_TB_FLAGS) $(call vl_jobs,$(2)) $(addprefix -f ,$($(1)_FILES)) \
	  $($(1)_C) --top-module $($(1)_TOP) -Mdir $(BUILD)/vl/$(2) -o V$(2) > $(BUILD)/vl/$(2)/build.log 2>&1 || \
	  { tail -40 $(BUILD)/vl/$(2)/build.log; echo "FAIL $(1): Verilator build"; exit 1; }
endef

define vl_run
	@for seed in $(call test_seeds,$(1)); do \
	  log=$(BUILD)/vl/$(call vl_key,$(1))/$(1).seed$$seed.log; \
	  $(BUILD)/vl/$(call vl_key,$(1))/V$(call vl_key,$(1)) +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $($(1)_ARGS) > $$log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -Eq $(call test_pass,$(1)) $$log; then \
	    tail -40 $$log; echo "FAIL $(1) Verilator seed $$seed (exit $$rc)"; exit 1; \
	  fi; \
	  echo "pass $(1) Verilator seed $$seed"; \
	done
endef

# Each seed of the simulator is a target of its own, so that make -j runs the seeds of a long
# test side by side.
sim_seeds = $(foreach s,$(call test_seeds,$(1)),sim-$(1).seed$(s))

define test_rules
.PHONY: test-$(1) sim-$(1) vl-$(1) vlbuild-$(call vl_key,$(1)) $(call sim_seeds,$(1))
test-$(1): sim-$(1) vl-$(1)
sim-$(1): $(call sim_seeds,$(1))
$(call sim_seeds,$(1)): sim-$(1).seed%: $$($(1)_DEPS)
	$$(call sim_run,$(1),$$*)
vl-$(1): vlbuild-$(call vl_key,$(1))
	$$(call vl_run,$(1))
endef

define vl_build_rules
vlbuild-$(call vl_key,$(1)): $$($(1)_DEPS)
	$$(call vl_build,$(1),$(call vl_key,$(1)))
endef

include tools/tools.mk
include syn/pnr/units.mk
include tools/pnr.mk
include tools/gate.mk

# PORT BUDGET
# Reads the unit and parent netlists and unit.sdc only, so it synthesizes nothing. The second
# run removes one entry at a time from copies of unit.sdc, a planted bug, and fails unless it
# is reported.
.PHONY: pnr-budget
pnr-budget:
	$(PYTHON) scripts/budget_check.py --build $(PNR_DIR) --units syn/pnr/units.mk --sdc $(PNR_SDC)
	$(PYTHON) scripts/budget_check.py --build $(PNR_DIR) --units syn/pnr/units.mk --sdc $(PNR_SDC) --self-check

$(foreach t,$(UNIT_TESTS) $(TOP_TESTS),$(eval $(call test_rules,$(t))))

# One build rule per key, made from the first test that names it
$(foreach k,$(sort $(foreach t,$(UNIT_TESTS) $(TOP_TESTS),$(call vl_key,$(t)))),\
  $(eval $(call vl_build_rules,$(firstword $(foreach t,$(UNIT_TESTS) $(TOP_TESTS),\
    $(if $(filter $(k),$(call vl_key,$(t))),$(t)))))))

clean:
	rm -rf $(BUILD)

# COVERAGE
# Line and branch coverage of rtl/ in Verilator, over every unit and top-level test and seed
# that the test target runs. A test that fails fails the target.
VERILATOR_COVERAGE ?= verilator_coverage
COV_DIR := $(BUILD)/cov
COV_FLAGS := --coverage-line --coverage-user
COV_MIN ?= 90
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_TESTS := $(filter-out $(KNOWN_ISSUE_TESTS),$(TOP_TESTS)) $(UNIT_TESTS)
COV_DATS := $(foreach t,$(COV_TESTS),$(foreach s,$(call test_seeds,$(t)),$(COV_DIR)/dat/$(t).seed$(s).dat))

.PHONY: coverage-runs

coverage: coverage-runs
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COV_DATS)
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/annotate.log
	$(PYTHON) scripts/coverage_report.py --dat $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	  --min $(COV_MIN) --holes 20 --json $(COV_DIR)/coverage.json | tee $(COV_DIR)/report.txt; \
	  exit $${PIPESTATUS[0]}

coverage-runs: $(addprefix cov-,$(COV_TESTS))

define cov_build
	@rm -rf $(COV_DIR)/vl/$(2) && mkdir -p $(COV_DIR)/vl/$(2)
	$(call vl_nice,$(2)) $(VERILATOR) $(VL_TB_FLAGS) $(call vl_jobs,$(2)) $(COV_FLAGS) \
	  $(addprefix -f ,$($(1)_FILES)) $($(1)_C) --top-module $($(1)_TOP) -Mdir $(COV_DIR)/vl/$(2) -o V$(2) \
	  > $(COV_DIR)/vl/$(2)/build.log 2>&1 || \
	  { tail -40 $(COV_DIR)/vl/$(2)/build.log; echo "FAIL $(1): Verilator coverage build"; exit 1; }
endef

define cov_run
	@mkdir -p $(COV_DIR)/dat
	@for seed in $(call test_seeds,$(1)); do \
	  log=$(COV_DIR)/vl/$(call vl_key,$(1))/$(1).seed$$seed.log; \
	  dat=$(COV_DIR)/dat/$(1).seed$$seed.dat; rm -f $$dat; \
	  $(COV_DIR)/vl/$(call vl_key,$(1))/V$(call vl_key,$(1)) +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +verilator+coverage+file+$$dat $($(1)_ARGS) > $$log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || ! grep -Eq $(call test_pass,$(1)) $$log || [ ! -s $$dat ]; then \
	    tail -40 $$log; echo "FAIL $(1) Verilator coverage seed $$seed (exit $$rc)"; exit 1; \
	  fi; \
	  echo "pass $(1) Verilator coverage seed $$seed"; \
	done
endef

define cov_rules
.PHONY: cov-$(1)
cov-$(1): covbuild-$(call vl_key,$(1))
	$$(call cov_run,$(1))
endef

define cov_build_rules
.PHONY: covbuild-$(call vl_key,$(1))
covbuild-$(call vl_key,$(1)): $$($(1)_DEPS)
	$$(call cov_build,$(1),$(call vl_key,$(1)))
endef

$(foreach t,$(COV_TESTS),$(eval $(call cov_rules,$(t))))

$(foreach k,$(sort $(foreach t,$(COV_TESTS),$(call vl_key,$(t)))),\
  $(eval $(call cov_build_rules,$(firstword $(foreach t,$(COV_TESTS),\
    $(if $(filter $(k),$(call vl_key,$(t))),$(t)))))))

# FORMAL
# One .sby file a unit. The prover exits non-zero when any task fails or ends undecided.
SBY ?= sby
FORMAL_UNITS := burst_split fifo job_table job_engine result_writer code_table layer_seq ms_decoder \
  sq_fetch

# The job engine is proved at 4 tags, on a copy of the package with the tag count reduced
FORMAL_PKG4 := $(BUILD)/formal/pkg4/dgn_pkg.sv
$(FORMAL_PKG4): rtl/dgn_pkg.sv
	@mkdir -p $(dir $@)
	sed -e 's/TAGS = 64;/TAGS = 4;/' -e 's/TAG_W = 6;/TAG_W = 2;/' $< > $@
	@grep -q 'TAGS = 4;' $@ && grep -q 'TAG_W = 2;' $@ || { rm -f $@; echo "FAIL $@: tag count not reduced"; exit 1; }
formal-job_engine formal-mutants formal-xor-mutants: $(FORMAL_PKG4)
formal-job_engine formal-mutants formal-xor-mutants: export DGN_FORMAL_PKG4 = $(abspath $(FORMAL_PKG4))

.PHONY: formal formal-mutants

formal: $(addprefix formal-,$(FORMAL_UNITS))

formal-%:
	@mkdir -p $(BUILD)/formal
	@log=$(BUILD)/formal/$*.log; \
	echo "$(SBY) -f --prefix $(BUILD)/formal/$* formal/$*.sby"; \
	$(SBY) -f --prefix $(BUILD)/formal/$* formal/$*.sby > $$log 2>&1; rc=$$?; \
	grep -E '\] DONE \(' $$log; \
	if [ $$rc -ne 0 ]; then \
	  grep -E 'failed assertion|ERROR' $$log | head -20; echo "FAIL formal $* (exit $$rc)"; exit 1; \
	fi

# The layer sequencer is proved with a copy of the package at 8 information columns and 8 block
# rows, and each of its planted changes must fail the proof.
LAYER_SEQ_PKG_DIR := $(BUILD)/formal/layer_seq_pkg
export LAYER_SEQ_PKG := $(abspath $(LAYER_SEQ_PKG_DIR))

formal-layer_seq: $(LAYER_SEQ_PKG_DIR)/dgn_pkg.sv

$(LAYER_SEQ_PKG_DIR)/dgn_pkg.sv: rtl/dgn_pkg.sv formal/small_pkg.py
	$(PYTHON) formal/small_pkg.py --kb 8 --mb-max 8 --out $@

formal: formal-layer_seq-mutants

.PHONY: formal-layer_seq-mutants
formal-layer_seq-mutants: $(LAYER_SEQ_PKG_DIR)/dgn_pkg.sv
	@mkdir -p $(BUILD)/formal
	$(PYTHON) formal/mutants.py --out $(BUILD)/formal/layer_seq_mutants --units layer_seq --jobs $(JOBS)

# Planted changes of the XOR checks of the fetch and of the job engine's XOR rules, each run until
# its target fails
XOR_MUTANTS := fx_count fx_mq fx_align fx_ends fx_overlap fx_word je_xor_use je_xor_held \
  je_xor_stage je_xor_ok je_xor_commit je_xor_escalate

formal: formal-xor-mutants

.PHONY: formal-xor-mutants
formal-xor-mutants:
	@mkdir -p $(BUILD)/formal
	$(PYTHON) formal/mutants.py --out $(BUILD)/formal/xor_mutants --only $(XOR_MUTANTS) --jobs $(JOBS) --stop

# Planted changes of the min-sum engine's post-processed answers, each run until its target fails
# and then in the simulator
PP_MUTANTS := ms_pp_first ms_pp_weight ms_pp_iter ms_pp_flag ms_pp_wmax

formal: formal-pp-mutants

.PHONY: formal-pp-mutants
formal-pp-mutants:
	@mkdir -p $(BUILD)/formal
	$(PYTHON) formal/mutants.py --out $(BUILD)/formal/pp_mutants --only $(PP_MUTANTS) --jobs $(JOBS) --stop \
	  --sim-cmd "$(FORMAL_SIM_CMD)"

# Flipping core against the copy with mutant M30 applied, lanes cut out, and a planted change
# that the harness must catch. It runs for about 10 minutes, so CI leaves it out.
M30_OUT := $(BUILD)/formal/m30
.PHONY: formal-m30
formal-m30:
	@rm -rf $(M30_OUT) && mkdir -p $(M30_OUT)
	$(PYTHON) formal/equiv_mutant.py --id M30 --out $(M30_OUT)/mutants/m30/dgn_bf_core_mutant.sv
	$(PYTHON) formal/equiv_mutant.py --file rtl/dgn_bf_core.sv --line 248 --old "word_q <= word_q + BF_WORD_W'(1);" \
	  --new "word_q <= word_q + BF_WORD_W'(2);" --out $(M30_OUT)/mutants/check/dgn_bf_core_mutant.sv
	@M30_MUTANTS=$(abspath $(M30_OUT))/mutants $(SBY) -f --prefix $(M30_OUT)/run formal/m30_equiv.sby control \
	  > $(M30_OUT)/control.log 2>&1 \
	  || { grep -E 'failed assertion|ERROR|DONE' $(M30_OUT)/control.log; echo "FAIL formal-m30 control"; exit 1; }
	@grep -E '\] DONE \(' $(M30_OUT)/control.log
	@M30_MUTANTS=$(abspath $(M30_OUT))/mutants $(SBY) -f --prefix $(M30_OUT)/run formal/m30_equiv.sby check \
	  > $(M30_OUT)/check.log 2>&1; \
	  grep -q 'DONE (FAIL' $(M30_OUT)/check.log && grep -q 'failed assertion' $(M30_OUT)/check.log \
	  || { grep -E 'DONE|ERROR' $(M30_OUT)/check.log; echo "FAIL formal-m30: planted change not caught"; exit 1; }
	@echo "formal-m30: control proved, planted change caught"

# Deliberate bugs in copies, one a property, each caught by the proof and by the simulation
formal-mutants: $(LAYER_SEQ_PKG_DIR)/dgn_pkg.sv
	@mkdir -p $(BUILD)/formal
	$(PYTHON) formal/mutants.py --out $(BUILD)/formal/mutants --jobs $(JOBS) --sim-cmd "$(FORMAL_SIM_CMD)"

# Code table against mutant M32 and min-sum view against mutant M33, each with a planted change
# that the harness must catch. The strict task must fail, because M33 drives a different edge
# count from reset to the first build. It runs for about a minute, so CI leaves it out.
M32_M33_OUT := $(BUILD)/formal/m32_m33
M32_M33_SBY = M32_M33_MUTANTS=$(abspath $(M32_M33_OUT))/mutants $(SBY) -f
.PHONY: formal-m32-m33
formal-m32-m33:
	@rm -rf $(M32_M33_OUT) && mkdir -p $(M32_M33_OUT)
	$(PYTHON) formal/equiv_mutant.py --id M32 --out $(M32_M33_OUT)/mutants/m32/dgn_code_table_mutant.sv
	$(PYTHON) formal/equiv_mutant.py --file rtl/dgn_code_table.sv --line 390 \
	  --old "slot_written_q <= &written_q[check_slot_d];" --new "slot_written_q <= |written_q[check_slot_d];" \
	  --out $(M32_M33_OUT)/mutants/m32_check/dgn_code_table_mutant.sv
	$(PYTHON) formal/equiv_mutant.py --id M33 --out $(M32_M33_OUT)/mutants/m33/dgn_ms_view_mutant.sv
	$(PYTHON) formal/equiv_mutant.py --file rtl/dgn_ms_view.sv --line 204 \
	  --old "+ (EDGE_W + 1)'(group_sum_q[2]) + (EDGE_W + 1)'(group_sum_q[3]);" \
	  --new "+ (EDGE_W + 1)'(group_sum_q[2]) + (EDGE_W + 1)'(group_sum_q[3]) + (EDGE_W + 1)'(1);" \
	  --out $(M32_M33_OUT)/mutants/m33_check/dgn_ms_view_mutant.sv
	@for unit in m32 m33; do \
	  log=$(M32_M33_OUT)/$${unit}_equiv.log; \
	  $(M32_M33_SBY) --prefix $(M32_M33_OUT)/$$unit formal/$${unit}_equiv.sby equiv > $$log 2>&1 \
	    || { grep -E 'failed assertion|ERROR|DONE' $$log; echo "FAIL formal-m32-m33 $$unit equiv"; exit 1; }; \
	  grep -E '\] DONE \(' $$log; \
	  log=$(M32_M33_OUT)/$${unit}_check.log; \
	  $(M32_M33_SBY) --prefix $(M32_M33_OUT)/$$unit formal/$${unit}_equiv.sby check > $$log 2>&1; \
	  grep -q 'DONE (FAIL' $$log && grep -q 'failed assertion' $$log \
	    || { grep -E 'DONE|ERROR' $$log; echo "FAIL formal-m32-m33: planted change in $$unit not caught"; exit 1; }; \
	done
	@log=$(M32_M33_OUT)/m33_strict.log; \
	$(M32_M33_SBY) --prefix $(M32_M33_OUT)/m33 formal/m33_equiv.sby strict > $$log 2>&1; \
	grep -q 'DONE (FAIL' $$log && grep -q 'failed assertion.*edges_reset_f' $$log \
	  || { grep -E 'DONE|ERROR' $$log; echo "FAIL formal-m32-m33: M33 edge count equal from reset"; exit 1; }
	@echo "formal-m32-m33: M32 and M33 proved, planted changes caught, M33 edge count differs before the first build"

# Message unit against M39 and the pass pipeline's control against M41, each with a planted change
# that the harness must catch. Outside CI with the other mutant proofs.
M39_M41_OUT := $(BUILD)/formal/m39_m41
M39_M41_SBY = M39_M41_MUTANTS=$(abspath $(M39_M41_OUT))/mutants $(SBY) -f
.PHONY: formal-m39-m41
formal-m39-m41:
	@rm -rf $(M39_M41_OUT) && mkdir -p $(M39_M41_OUT)
	$(PYTHON) formal/equiv_mutant.py --id M39 --out $(M39_M41_OUT)/mutants/m39/dgn_ms_msg_mutant.sv
	$(PYTHON) formal/equiv_mutant.py --id M41 --out $(M39_M41_OUT)/mutants/m41/dgn_ms_pass_mutant.sv
	$(PYTHON) formal/equiv_mutant.py --file rtl/dgn_ms_msg.sv --line 42 \
	  --old "    if (r < MB_MAX) begin : g_used" --new "    if (r < MB_MAX - 1) begin : g_used" \
	  --out $(M39_M41_OUT)/mutants/m39_check/dgn_ms_msg_mutant.sv
	$(PYTHON) formal/equiv_mutant.py --file rtl/dgn_ms_pass.sv --line 100 \
	  --old "      valid_q <= '0;" --new "      valid_q <= '1;" \
	  --out $(M39_M41_OUT)/mutants/m41_check/dgn_ms_pass_mutant.sv
	@for unit in m39 m41; do \
	  log=$(M39_M41_OUT)/$${unit}_equiv.log; \
	  $(M39_M41_SBY) --prefix $(M39_M41_OUT)/$$unit formal/$${unit}_equiv.sby equiv > $$log 2>&1 \
	    || { grep -E 'failed assertion|ERROR|DONE' $$log; echo "FAIL formal-m39-m41 $$unit equiv"; exit 1; }; \
	  grep -E '\] DONE \(' $$log; \
	  log=$(M39_M41_OUT)/$${unit}_check.log; \
	  $(M39_M41_SBY) --prefix $(M39_M41_OUT)/$$unit formal/$${unit}_equiv.sby check > $$log 2>&1; \
	  grep -q 'DONE (FAIL' $$log && grep -q 'failed assertion' $$log \
	    || { grep -E 'DONE|ERROR' $$log; echo "FAIL formal-m39-m41: planted change in $$unit not caught"; exit 1; }; \
	done
	@echo "formal-m39-m41: M39 and M41 proved, planted changes caught"

# Estimator against M54, with a planted change that the harness must catch. The free task drops
# the image index rule and must fail, because M54 is equivalent only under it. Outside CI with the
# other mutant proofs.
M54_OUT := $(BUILD)/formal/m54
M54_SBY = M54_MUTANTS=$(abspath $(M54_OUT))/mutants $(SBY) -f --prefix $(M54_OUT)/m54 formal/m54_equiv.sby
.PHONY: formal-m54
formal-m54:
	@rm -rf $(M54_OUT) && mkdir -p $(M54_OUT)
	$(PYTHON) formal/equiv_mutant.py --id M54 --out $(M54_OUT)/mutants/m54/dgn_estimator_mutant.sv
	$(PYTHON) formal/equiv_mutant.py --file rtl/dgn_estimator.sv --line 157 \
	  --old "    for (int k = 0; k < IMAGES_MAX; k++) begin" --new "    for (int k = 0; k < IMAGES_MAX - 1; k++) begin" \
	  --out $(M54_OUT)/mutants/m54_check/dgn_estimator_mutant.sv
	@log=$(M54_OUT)/equiv.log; \
	$(M54_SBY) equiv > $$log 2>&1 \
	  || { grep -E 'failed assertion|ERROR|DONE' $$log; echo "FAIL formal-m54 equiv"; exit 1; }; \
	grep -E '\] DONE \(' $$log
	@log=$(M54_OUT)/check.log; \
	$(M54_SBY) check > $$log 2>&1; \
	grep -q 'DONE (FAIL' $$log && grep -q 'failed assertion' $$log \
	  || { grep -E 'DONE|ERROR' $$log; echo "FAIL formal-m54: planted change not caught"; exit 1; }
	@log=$(M54_OUT)/free.log; \
	$(M54_SBY) free > $$log 2>&1; \
	grep -q 'DONE (FAIL' $$log && grep -q 'failed assertion.*outputs_f' $$log \
	  || { grep -E 'DONE|ERROR' $$log; echo "FAIL formal-m54: M54 equal with an image index past the last image"; exit 1; }
	@echo "formal-m54: M54 proved for image indices up to 4, planted change caught, free index caught"

# Output unit against mutant M71, which changes only a lint sink that drives nothing. The
# structural equivalence of the two modules, with the FIFO, rate matcher and CRC as black
# boxes, must close, and a planted change of a response status must leave cells unproven.
M71_OUT := $(BUILD)/formal/m71
m71_equiv = yosys -q -l $(2) -p "read_slang -D SYNTHESIS -I rtl \
  --blackboxed-module dgn_fifo --blackboxed-module dgn_rate_match_out --blackboxed-module dgn_crc32 \
  --top dgn_ms_output --top dgn_ms_output_mutant rtl/dgn_pkg.sv rtl/dgn_fifo.sv rtl/dgn_rate_match_out.sv \
  rtl/dgn_crc32.sv rtl/dgn_ms_output.sv $(1); proc; async2sync; opt_clean; \
  equiv_make dgn_ms_output dgn_ms_output_mutant equiv; hierarchy -top equiv; \
  equiv_simple -seq 2; equiv_status -assert"
.PHONY: formal-m71
formal-m71:
	@rm -rf $(M71_OUT) && mkdir -p $(M71_OUT)
	$(PYTHON) formal/equiv_mutant.py --id M71 --out $(M71_OUT)/m71/dgn_ms_output_mutant.sv
	$(PYTHON) formal/equiv_mutant.py --file rtl/dgn_ms_output.sv --line 320 \
	  --old "      rsp_d.status = ST_ABORTED;" --new "      rsp_d.status = ST_READ_ERROR;" \
	  --out $(M71_OUT)/m71_check/dgn_ms_output_mutant.sv
	@$(call m71_equiv,$(M71_OUT)/m71/dgn_ms_output_mutant.sv,$(M71_OUT)/equiv.log) > /dev/null 2>&1 \
	  || { grep -E 'ERROR|unproven' $(M71_OUT)/equiv.log; echo "FAIL formal-m71 equiv"; exit 1; }
	@! $(call m71_equiv,$(M71_OUT)/m71_check/dgn_ms_output_mutant.sv,$(M71_OUT)/check.log) > /dev/null 2>&1 \
	  && grep -q 'unproven \$$equiv cells' $(M71_OUT)/check.log \
	  || { echo "FAIL formal-m71: planted change not caught"; exit 1; }
	@echo "formal-m71: M71 proved equivalent, planted change caught"

# MUTANTS
# Deliberate one-line test bugs from dv/mutants/table.csv, each applied to a copy of the tree.
MUTANT_UNITS ?= regs_ct job_engine axi_mgr crc32 rate_match encoder result_writer bf_decoder estimator
# Rows of the min-sum units and the soft combiner. Each runs only the cases of the ms_decoder
# test named in its args column of the table, because the whole test takes minutes a seed.
# M39 is listed but not simulated: its Verilator model runs too slowly for the script's time
# limit, and waivers.csv names the proof that replaces the run (dv/mutants/README.rst).
MUTANT_MS_IDS ?= M33 M34 M35 M36 M37 M38 M39 M40 M41 M42 M52 M59 M61 M62 M66 M67 M68 M70 M71 M72 M73 M75 M78 M79 M80 M81
MUTANT_FLAGS ?=

.PHONY: mutants
mutants:
	$(PYTHON) scripts/mutants.py run --work $(BUILD)/mutants --units $(MUTANT_UNITS) $(MUTANT_FLAGS)
	$(PYTHON) scripts/mutants.py run --work $(BUILD)/mutants-ms --ids $(MUTANT_MS_IDS) $(MUTANT_FLAGS)
