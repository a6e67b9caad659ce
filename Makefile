# Urbana-T2T build and test entry points
SHELL := /bin/bash
export TMPDIR ?= /tmp
BUILD ?= build
PYTHON ?= python3

include tools/tools.mk
-include dv/tb/top.mk

UNITS := $(notdir $(wildcard dv/unit/*))

.PHONY: all lint test elab model clean

all: lint elab test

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

clean:
	rm -rf $(BUILD)
