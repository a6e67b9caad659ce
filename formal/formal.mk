# SymbiYosys proofs at small sizes, with planted-bug checks
# One proof at a time in a make -j run, on the one job that make gives this
# target, and every core when run alone. A proof's time limit is wall time,
# so proofs must not run beside more jobs than there are cores.
FORMAL_JOBS ?= $(if $(findstring jobserver,$(MAKEFLAGS)),1,$(JOBS))

.PHONY: formal

formal:
	$(PYTHON) formal/run_proofs.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)

# The same proofs at larger sizes, a few minutes, outside CI
.PHONY: formal-large

formal-large:
	$(PYTHON) formal/run_proofs.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) --large --timeout 900
