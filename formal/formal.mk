# ============================================================================
# formal.mk : proofs and their SVA copies in simulation
# ============================================================================
include tools/formal_sim.mk

.PHONY: formal

formal:
	$(PYTHON) formal/run.py --build $(BUILD)/formal --jobs $(JOBS) --sim '$(FORMAL_SIM)'
