# ============================================================================
# Makefile : lint, tests, elaboration check and reference flow
# ============================================================================

BUILD  ?= build
JOBS   ?= $(shell nproc)
PYTHON ?= python3
BUILDS := m n

# Build for synthesis, layout and equivalence, and a unit for elab-unit
FLOW_BUILD ?= m
FLOW_TOP   ?= cas_top_$(FLOW_BUILD)
FLOW_LIST  ?= rtl/cas_$(FLOW_BUILD).f
FLOW_RESET ?= $(if $(filter cas_top_%,$(FLOW_TOP)),rst_n,$(if $(FLOW_UNIT_RESET),rst,none))

# A unit's reset is rst, and the datapath slots have none
FLOW_UNIT_FILE  = $(wildcard rtl/*/$(FLOW_TOP).sv)
FLOW_UNIT_RESET = $(shell grep -lE '^ *input +logic +rst,' $(FLOW_UNIT_FILE))

# A unit is given the parameters of FLOW_BUILD that it declares, and a top
# sets its own
FLOW_BUILD_M_m = 1
FLOW_BUILD_M_n = 0
FLOW_ROW_W_m   = $(shell sed -n 's/^ *localparam int DTCM_ROW_W_M *= *\([0-9]*\);.*/\1/p' rtl/common/cas_pkg.sv)
FLOW_ROW_W_n   = $(shell sed -n 's/^ *localparam int DTCM_ROW_W_N *= *\([0-9]*\);.*/\1/p' rtl/common/cas_pkg.sv)
flow_declares  = $(if $(FLOW_UNIT_FILE),$(shell grep -lwE 'parameter +(bit|int) +$(1)' $(FLOW_UNIT_FILE)))
FLOW_PARAMS   ?= $(if $(filter cas_top_%,$(FLOW_TOP)),,$(strip \
  $(if $(call flow_declares,BUILD_M),BUILD_M=$(FLOW_BUILD_M_$(FLOW_BUILD))) \
  $(if $(call flow_declares,ROW_W),ROW_W=$(FLOW_ROW_W_$(FLOW_BUILD))) \
  $(FLOW_PARAMS_$(FLOW_TOP))))

# The interrupt synchronizer is checked at the width that cas_dsp gives it
FLOW_PARAMS_cas_sync = WIDTH=$(shell sed -n 's/^ *localparam int *IRQ_EXT *= *\([0-9]*\);.*/\1/p' rtl/common/cas_pkg.sv)

include tools/tools.mk
include formal/formal.mk

.PHONY: all lint test test-times elab coverage mutants mutants-ci synth equiv equiv-synth pnr pnr-check gate gate-test gate-reset clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# The bound checkers are linted with each build, from the lists the
# top-level benches compile.
LINT_TARGETS := $(BUILDS:%=lint-%)
.PHONY: $(LINT_TARGETS)

lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%:
	verilator --lint-only -Wall --top-module cas_top_$* rtl/lint_waivers.vlt \
	  -f rtl/cas_$*.f -f rtl/chk/cas_chk_$*.f
	slang --quiet --top cas_top_$* -f rtl/cas_$*.f -f rtl/chk/cas_chk_$*.f

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
# One run with coverage instrumentation serves both targets: make test judges
# the tests, and make coverage reports that run's coverage when it ran on the
# same tree, or runs the tests first when it did not. make test-times records
# the run times of the last run, which order the jobs.
TEST_CHECKS = --check turbo_model "$(PYTHON) dv/turbo/model/check_model.py" \
  --check turbo_decode_model "$(PYTHON) dv/turbo/model/check_decode.py" \
  --check viterbi_model "$(PYTHON) dv/viterbi/model/check_model.py" \
  --check fft_model "$(PYTHON) dv/fft/model/check_model.py"

# TESTS limits a run to the named tests, without the model checks, and
# MUTANTS to the named mutant rows.
TEST_ONLY   = $(if $(TESTS),--only $(TESTS),$(TEST_CHECKS))
MUTANT_ONLY = $(if $(MUTANTS),--only $(MUTANTS))

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) $(TEST_ONLY)

coverage:
	$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --coverage

test-times:
	$(PYTHON) dv/run_tests.py --build $(BUILD) --save-times

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# Each build is checked whole, and then each unit alone as the top with the
# parameters of its build. The whole build passes an undriven output of a unit
# that no other unit reads, so only the unit check finds it. Every check runs,
# and the target fails if any of them failed.
ELAB_UNITS   = cas_dtcm cas_v0 cas_v1 cas_scalar cas_sync cas_fetch cas_decode cas_lsu cas_mpu \
  cas_dma cas_sys cas_sysbus_merge
ELAB_UNITS_m = $(ELAB_UNITS) cas_dma_axi
ELAB_UNITS_n = $(ELAB_UNITS) cas_dma_ahb

ELAB_TARGETS := $(BUILDS:%=elab-%)
.PHONY: $(ELAB_TARGETS) elab-unit

elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD)/elab
	@failed=""; \
	$(call elab_check,$*,cas_top_$*,rtl/cas_$*.f) > $(BUILD)/elab/$*.log 2>&1 || failed=" cas_top_$*"; \
	cat $(BUILD)/elab/$*.log; \
	for unit in $(ELAB_UNITS_$*); do \
	  $(MAKE) --no-print-directory elab-unit FLOW_BUILD=$* FLOW_TOP=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "elab-$*: failed:$$failed"; exit 1; fi

elab-unit:
	@mkdir -p $(BUILD)/elab
	@echo "elab-unit: $(FLOW_TOP) $(FLOW_PARAMS)"
	@$(call elab_check,$(FLOW_BUILD),$(FLOW_TOP),$(FLOW_LIST),$(FLOW_PARAMS)) \
	  > $(BUILD)/elab/$(FLOW_BUILD)_$(FLOW_TOP).log 2>&1; \
	  status=$$?; cat $(BUILD)/elab/$(FLOW_BUILD)_$(FLOW_TOP).log; exit $$status

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
# A row's test is run on the unchanged design only when make test did not
# run on this tree.
mutants:
	$(PYTHON) mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS) --baseline $(BUILD) \
	  --cache $(BUILD)/ccache $(MUTANT_ONLY)

mutants-ci:
	$(PYTHON) mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS) --live-only --baseline $(BUILD) \
	  --cache $(BUILD)/ccache $(MUTANT_ONLY)

# ----------------------------------------------------------------------------
# Reference flow, outside CI
# ----------------------------------------------------------------------------
SYNTH_DIR = $(BUILD)/synth/$(FLOW_BUILD)/$(FLOW_TOP)

FLOW_EFFORT ?= medium

synth:
	$(call synthesize,$(FLOW_BUILD),$(FLOW_TOP),$(FLOW_LIST),$(SYNTH_DIR),$(FLOW_RESET),$(FLOW_PARAMS),, \
	  $(FLOW_EFFORT))

# equiv proves the routed netlist of FLOW_TOP and fails when there is none,
# and equiv-synth proves the synthesized netlist.
ROUTED_NETLIST = $(PNR_DIR)/results/asap7/cascais_$(FLOW_BUILD)/base/6_final.v

# A unit may name a reset (FLOW_EQUIV_RESET_unit = NAME=VALUE) from which
# both designs start. No unit does, so every proof starts from any power-up
# state.

equiv:
	$(call equivalence,$(FLOW_BUILD),$(FLOW_TOP),$(FLOW_LIST),$(SYNTH_DIR),$(ROUTED_NETLIST),$(FLOW_PARAMS), \
	  $(FLOW_EQUIV_RESET_$(FLOW_TOP)))

equiv-synth: synth
	$(call equivalence,$(FLOW_BUILD),$(FLOW_TOP),$(FLOW_LIST),$(SYNTH_DIR),,$(FLOW_PARAMS), \
	  $(FLOW_EQUIV_RESET_$(FLOW_TOP)))

# Each layout is judged by its reports: every net routed, no DRC violation
# after routing, no negative setup or hold slack at either corner, and no pin
# past its slew, capacitance or fan-out limit at either corner unless
# LIMIT_WAIVERS names it with a reason. pnr-check judges the last layout again.
PNR_DIR       = $(BUILD)/pnr/$(FLOW_BUILD)/$(FLOW_TOP)
LIMIT_WAIVERS = syn/limit_waivers.txt

pnr: synth
	$(call place_and_route,$(FLOW_BUILD),$(FLOW_TOP),$(SYNTH_DIR)/$(FLOW_TOP).v,$(PNR_DIR))
	$(call layout_check,$(PNR_DIR),cascais_$(FLOW_BUILD),$(LIMIT_WAIVERS))

pnr-check:
	$(call layout_check,$(PNR_DIR),cascais_$(FLOW_BUILD),$(LIMIT_WAIVERS))

# ----------------------------------------------------------------------------
# Gate-level runs of a whole build's netlist, outside CI
# ----------------------------------------------------------------------------
# gate-test runs one top-level test on the netlist that make synth wrote for
# FLOW_BUILD, once for each SRAM fill seed of GATE_SEEDS, and gate-reset
# checks that every control output is known after a reset from X. Neither
# builds the netlist, so both fail when it is missing. Every seed is run, and
# gate-test fails if any of them failed.
GATE_TOP     = cas_top_$(FLOW_BUILD)
GATE_NETLIST = $(BUILD)/synth/$(FLOW_BUILD)/$(GATE_TOP)/$(GATE_TOP).v
GATE_DIR     = $(BUILD)/gate/$(GATE_TOP)
GATE_TEST   ?= smoke
GATE_SEEDS  ?= 1 2 3
GATE_ARGS_m  =
GATE_ARGS_n  = +define+CAS_TB_BUILD_N

gate: gate-test gate-reset

gate-test:
	@failed=""; \
	for fill in $(GATE_SEEDS); do \
	  echo "gate-test: $(GATE_TEST), SRAM fill seed $$fill"; \
	  $(call gate_simulation,$(GATE_NETLIST),tb_cas_top,dv/gate/top.f,$(GATE_DIR)/$(GATE_TEST)_fill$$fill.log, \
	    $(GATE_ARGS_$(FLOW_BUILD)) +test=$(GATE_TEST) +seed=1 +ram_fill_seed=$$fill) || failed="$$failed $$fill"; \
	done; \
	if [ -n "$$failed" ]; then echo "gate-test: failed with SRAM fill seeds:$$failed"; exit 1; fi

gate-reset:
	$(call gate_simulation,$(GATE_NETLIST),tb_cas_reset_x,dv/gate/reset_x.f,$(GATE_DIR)/reset_x.log,$(GATE_ARGS_$(FLOW_BUILD)))

clean:
	rm -rf $(BUILD)
