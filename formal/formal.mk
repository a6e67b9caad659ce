# SymbiYosys proofs at small sizes, with planted-bug checks
FORMAL_JOBS ?= 2

.PHONY: formal

formal:
	$(PYTHON) formal/run_proofs.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)

# The same proofs at larger sizes, a few minutes, outside CI
.PHONY: formal-large

formal-large:
	$(PYTHON) formal/run_proofs.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) --large --timeout 900
