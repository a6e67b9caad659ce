# Urbana-T2T build and test entry points
SHELL := /bin/bash
export TMPDIR ?= /tmp
BUILD ?= build
PYTHON ?= python3
TOP ?= ut_t2t_top
RTL_F ?= rtl/ut_t2t.f

# Sub-makes whose jobs run side by side draw on the caller's make -j pool;
# without one, $(call pool,N) gives them N jobs of their own
JOBS ?= $(shell nproc)
pool = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(1))

include tools/tools.mk
include tools/synth.mk
include dv/tb/top.mk
include formal/formal.mk

# Unit testbenches that run in the test target
UNIT_TESTS ?= common parser arbiter arbiter_props lookup book weight est fsm risk builder decision cfg cfg_props mon refmodel ring_props tags_props audit_build
LINT_WAIVERS := rtl/lint/verilator.vlt

.PHONY: all lint lint-verilator lint-slang lint-format lint-tables elab test units test-log test-status mutants \
  props-planted model macro-table clean

all: lint elab test

# Lint of the shipped build
lint: lint-verilator lint-slang lint-format lint-tables

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -f $(RTL_F)

lint-slang:
	slang --top $(TOP) -f $(RTL_F) -Wextra -Werror

lint-format:
	@bad=0; for f in $$(git ls-files 'rtl/*.sv'); do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "not formatted: $$f"; bad=1; }; \
	done; exit $$bad

# Generated constant tables match their generators
lint-tables:
	$(PYTHON) rtl/book/gen_recip_table.py --check
	$(PYTHON) rtl/lookup/gen_hash_matrix.py --check

# Elaboration by synthesis: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(SYN_LINT) --top $(TOP) -f $(RTL_F) > $(BUILD)/elab/elab.log 2>&1; \
	  rc=$$?; tail -n 20 $(BUILD)/elab/elab.log; exit $$rc

# Self-checking tests
test: units $(TOP_TESTS)

# Every unit testbench runs, and the count of those that passed is kept for
# the CI summary
units:
	@mkdir -p $(BUILD)/totals
	@rm -f $(foreach u,$(UNIT_TESTS),$(BUILD)/unit/$(u)/passed)
	@$(MAKE) -k --no-print-directory -Otarget $(call pool,$(JOBS)) $(addprefix unit-,$(UNIT_TESTS)); \
	  rc=$$?; passed=0; \
	  for u in $(UNIT_TESTS); do test -f $(BUILD)/unit/$$u/passed && passed=$$((passed + 1)); done; \
	  echo "$$passed passed, $$(($(words $(UNIT_TESTS)) - passed)) failed" | tee $(BUILD)/totals/units.txt; \
	  exit $$rc

# Unit testbench: dv/unit/NAME holds tb.f (top module tb_NAME), an optional
# gen.py run before the simulation and an optional check.py run after it;
# dv/unit/NAME/dut names the module that starts from a random state
unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@if [ -f dv/unit/$*/gen.py ]; then $(PYTHON) dv/unit/$*/gen.py --out $(BUILD)/unit/$* || exit 1; fi
	cd $(BUILD)/unit/$* && $(SIM) -F $(CURDIR)/dv/unit/$*/tb.f --top tb_$* $(SIM_FLAGS) \
	  $$(test -f $(CURDIR)/dv/unit/$*/dut && echo $(SIM_RANDOM_MODULE_FLAG) $$(cat $(CURDIR)/dv/unit/$*/dut)) > sim.log 2>&1; \
	  rc=$$?; tail -n 20 sim.log; exit $$rc
	@if [ -f dv/unit/$*/check.py ]; then $(PYTHON) dv/unit/$*/check.py --dir $(BUILD)/unit/$* || exit 1; fi
	@touch $(BUILD)/unit/$*/passed

# Top-level tests that read the decision log closely
test-log:
	$(MAKE) test-top TB_TESTS="main_path kill_mid_burst log_overflow log_reset"

# Top-level tests that read the counters and interrupts that the status unit
# maps
test-status:
	$(MAKE) test-top TB_TESTS="status_irq main_path long_frames abort_causes four_pairs_limit kill_mid_burst"

# The top-level suite cut to one test (make test-top-main_path), which the
# planted faults of the log and the status unit run
test-top-%:
	$(MAKE) test-top TB_TESTS=$*

# Planted faults, each applied to a copy and run against its test. The
# runner takes its jobs from the make -j pool, so the line starts with +.
mutants: tb-cases
	@mkdir -p $(BUILD)/totals
	+$(PYTHON) scripts/mutants.py run --work $(BUILD)/mutants --cases $(abspath $(TB_CASES)) --jobs $(JOBS) \
	  --total $(BUILD)/totals/mutants.txt

# Planted faults against the property testbenches, each in a copy (outside CI)
props-planted:
	$(PYTHON) scripts/props_planted.py --work $(BUILD)/props_planted --jobs 2

# RAM macros of synthesized netlists by wrapper instance, as LABEL=NETLIST
# pairs, with their outline and their area with the layout's rows' halo
# (MACRO_TABLE_FLAGS=--rst gives a list-table)
MACRO_RUNS ?= netlist=$(SYNTH_DIR)/$(TOP).v
macro-table:
	$(PYTHON) syn/macro_table.py $(MACRO_RUNS) --lef-dir $(PLATFORM_DIR)/lef \
	  --layout-config syn/layout/config.mk --tile-pkg rtl/common/ut_ram_tile_pkg.sv $(MACRO_TABLE_FLAGS)

# Murphi models of the arbiter, outside CI
model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model

clean:
	rm -rf $(BUILD)
