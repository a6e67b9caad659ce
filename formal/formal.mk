# SymbiYosys proofs at small sizes, with planted-bug checks
# Two proofs at a time beside the other targets of a make -j run, every core
# when run alone
FORMAL_JOBS ?= $(if $(findstring jobserver,$(MAKEFLAGS)),2,$(JOBS))

.PHONY: formal

formal:
	$(PYTHON) formal/run_proofs.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)

# The same proofs at larger sizes, a few minutes, outside CI
.PHONY: formal-large

formal-large:
	$(PYTHON) formal/run_proofs.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) --large --timeout 900
