# ============================================================================
# Makefile : lint, tests, elaboration check and reference flow
# ============================================================================

BUILD  ?= build
JOBS   ?= $(shell nproc)
PYTHON ?= python3
BUILDS := m n

# Build for synthesis, layout and equivalence, whole or one unit at a time
FLOW_BUILD ?= m
FLOW_TOP   ?= cas_top_$(FLOW_BUILD)
FLOW_LIST  ?= rtl/cas_$(FLOW_BUILD).f
FLOW_RESET ?= rst_n

include tools/tools.mk
include formal/formal.mk

.PHONY: all lint test elab coverage mutants mutants-ci synth equiv pnr clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# The bound checkers are linted with each build.
LINT_TARGETS := $(BUILDS:%=lint-%)
CHECKERS     := $(sort $(wildcard rtl/chk/*.sv))
.PHONY: $(LINT_TARGETS)

lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%:
	verilator --lint-only -Wall --top-module cas_top_$* rtl/lint_waivers.vlt \
	  -f rtl/cas_$*.f $(CHECKERS)
	slang --quiet --top cas_top_$* -f rtl/cas_$*.f $(CHECKERS)

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
test:
	$(PYTHON) dv/turbo/model/check_model.py
	$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS)

coverage:
	$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --coverage

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
ELAB_TARGETS := $(BUILDS:%=elab-%)
.PHONY: $(ELAB_TARGETS)

elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD)/elab
	$(call elab_check,$*,cas_top_$*,rtl/cas_$*.f) > $(BUILD)/elab/$*.log 2>&1; \
	  status=$$?; cat $(BUILD)/elab/$*.log; exit $$status

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
mutants:
	$(PYTHON) mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS)

mutants-ci:
	$(PYTHON) mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS) --live-only

# ----------------------------------------------------------------------------
# Reference flow, outside CI
# ----------------------------------------------------------------------------
SYNTH_DIR = $(BUILD)/synth/$(FLOW_TOP)

synth:
	$(call synthesize,$(FLOW_BUILD),$(FLOW_TOP),$(FLOW_LIST),$(SYNTH_DIR),$(FLOW_RESET))

equiv: synth
	$(call equivalence,$(FLOW_BUILD),$(FLOW_TOP),$(FLOW_LIST),$(SYNTH_DIR))

pnr: synth
	$(call place_and_route,$(FLOW_BUILD),$(FLOW_TOP),$(SYNTH_DIR)/$(FLOW_TOP).v,$(BUILD)/pnr/$(FLOW_TOP))

clean:
	rm -rf $(BUILD)
