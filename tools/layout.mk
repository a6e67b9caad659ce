# Layout unit by unit with the stock OpenROAD-flow-scripts run on laypnr, and
# equivalence of each routed unit with eqcheck (make pnr, outside CI)
# Largest first, so that a run of several at a time does not end on a large one
LAYOUT_UNITS ?= ut_integrity_mon ut_cfg ut_book ut_pair_fsm ut_feed_arbiter ut_audit ut_risk ut_spread_est \
  ut_order_builder ut_inst_lookup ut_rx_parser ut_event_map
UNIT ?=
LAYOUT_ROOT ?= $(BUILD)/pnr
LAYOUT_DIR ?= $(LAYOUT_ROOT)/$(UNIT)
LAYOUT_CONFIG ?= syn/layout/config.mk
LAYOUT_SDC ?= syn/ut_unit.sdc
LAYOUT_JOBS ?= 6
LAYOUT_DEFINES ?= UT_RAM_MACROS
LAYOUT_FLOW = $(abspath $(LAYOUT_DIR))/flow
LAYOUT_RESULTS = $(LAYOUT_FLOW)/results/asap7/$(UNIT)/base
LAYOUT_STAGE ?= finish

# The flow on laypnr. The netlist and SDC are placed as the flow's synthesis
# results, and -o keeps the flow from running its own synthesis over them.
# The flow's steps run one at a time (-j1) even under make -j: some of its
# files come from another file's rule, and in parallel it stopped with "No
# rule to make target 2_1_floorplan.sdc".
# The virtual clock of the port delays follows the clock tree's latency
# (layout_hooks.tcl).
LAYOUT_FLOW_VARS = DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) UNIT=$(UNIT) WORK_HOME=$(LAYOUT_FLOW) \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(LAYOUT_JOBS) \
  POST_FLOORPLAN_TCL=$(abspath tools/layout_hooks.tcl) \
  LAYOUT_NETLIST=$(abspath $(LAYOUT_DIR))/synth/$(UNIT).v LAYOUT_SDC=$(abspath $(LAYOUT_SDC))
LAYOUT_FLOW_MAKE = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile $(LAYOUT_FLOW_VARS) \
  -o $(LAYOUT_RESULTS)/1_2_yosys.v -o $(LAYOUT_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-synth pnr-flow pnr-eqv pnr-report pnr-near

# Without UNIT every unit is a job of the make -j pool and runs with
# LAYOUT_JOBS cores (make -j3 pnr LAYOUT_JOBS=2 runs three at once). The
# verdict lines of all of them close the run, which fails unless every unit
# passed.
ifeq ($(UNIT),)
LAYOUT_UNIT_RUNS = $(addprefix pnr-unit-,$(LAYOUT_UNITS))
.PHONY: $(LAYOUT_UNIT_RUNS)

pnr: $(LAYOUT_UNIT_RUNS)
	@failed=0; for unit in $(LAYOUT_UNITS); do \
	  cat $(LAYOUT_ROOT)/$$unit/verdict.txt 2>/dev/null || echo "pnr: $$unit FAIL: no verdict"; \
	  test -f $(LAYOUT_ROOT)/$$unit/passed || failed=1; \
	done; exit $$failed

# One unit. Its output goes to its own log, so that units side by side do not
# interleave, and a failing unit lets the others go on: the closing check
# above fails the run.
$(LAYOUT_UNIT_RUNS): pnr-unit-%:
	@mkdir -p $(LAYOUT_ROOT)/$*
	@rm -f $(LAYOUT_ROOT)/$*/verdict.txt $(LAYOUT_ROOT)/$*/passed
	@echo "pnr: $* started, log in $(LAYOUT_ROOT)/$*/pnr.log"
	@$(MAKE) --no-print-directory pnr UNIT=$* > $(LAYOUT_ROOT)/$*/pnr.log 2>&1 && touch $(LAYOUT_ROOT)/$*/passed; \
	  echo "pnr: $* ended: $$(cat $(LAYOUT_ROOT)/$*/verdict.txt 2>/dev/null || echo no verdict)"
else
# Each step runs, and the report decides: a step that failed leaves a report
# or a result missing
pnr:
	-$(MAKE) --no-print-directory pnr-synth
	-$(MAKE) --no-print-directory pnr-flow
	-$(MAKE) --no-print-directory pnr-eqv
	$(MAKE) --no-print-directory pnr-report
endif

pnr-synth: TOP = $(UNIT)
pnr-synth: SYNTH_SDC = $(LAYOUT_SDC)
pnr-synth: SYNTH_THREADS = $(LAYOUT_JOBS)
pnr-synth:
	$(call synth_run,$(abspath $(LAYOUT_DIR))/synth,$(LAYOUT_DEFINES))
	-$(PYTHON) tools/synth_summary.py --dir $(LAYOUT_DIR)/synth --period 2778
	@echo "Worst input-to-output path:"; head -n 60 $(LAYOUT_DIR)/synth/inout_path.txt
	$(PYTHON) tools/inout_check.py --dir $(LAYOUT_DIR)/synth --unit $(UNIT) --top rtl/top/ut_t2t_top.sv

pnr-flow:
	@rm -rf $(LAYOUT_FLOW) && mkdir -p $(LAYOUT_RESULTS)
	cp $(LAYOUT_DIR)/synth/$(UNIT).v $(LAYOUT_RESULTS)/1_2_yosys.v
	cp $(LAYOUT_SDC) $(LAYOUT_RESULTS)/1_2_yosys.sdc
	cd $(LAYOUT_DIR) && /usr/bin/time -v -o flow.time $(LAYOUT_FLOW_MAKE) $(LAYOUT_STAGE) > flow.log 2>&1; \
	  rc=$$?; tail -n 5 flow.log; exit $$rc

# Routed netlist against the unit's RTL. eqcheck refuses inputs in its own
# folder and paths through links, so its inputs lie one folder below it.
LAYOUT_EQV = $(abspath $(LAYOUT_DIR))/eqv
LAYOUT_EQV_WALL ?= 3600
pnr-eqv:
	@rm -rf $(LAYOUT_EQV) && mkdir -p $(LAYOUT_EQV)/in
	cp $(LAYOUT_RESULTS)/6_final.v $(LAYOUT_EQV)/in/routed.v
	$(SYN) ref --top $(UNIT) $(addprefix -D,$(LAYOUT_DEFINES)) -f $(RTL_F) -f rtl/common/macros.f \
	  $(addprefix --lib ,$(SYNTH_MACRO_LIBS)) -o $(LAYOUT_EQV)/in/ref.v --findings $(LAYOUT_EQV)/in/ref.findings \
	  > $(LAYOUT_EQV)/ref.log 2>&1 || { tail -n 20 $(LAYOUT_EQV)/ref.log; echo 5 > $(LAYOUT_EQV)/rc; exit 1; }
	$(PYTHON) tools/eqv_job.py --out $(LAYOUT_EQV)/job.yaml --top $(UNIT) --golden in/ref.v --netlist in/routed.v \
	  --hints $(abspath $(LAYOUT_DIR))/synth/stages --wall $(LAYOUT_EQV_WALL) --threads $(LAYOUT_JOBS) \
	  --libs $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)
	cd $(LAYOUT_EQV) && /usr/bin/time -v -o eqv.time $(EQV) --config job.yaml > eqv.log 2>&1; echo $$? > rc; \
	  tail -n 3 eqv.log; test $$(cat rc) -eq 0

# The verdict line of each run is also added to the log of all runs
pnr-report:
	@$(PYTHON) syn/layout/layout_report.py --dir $(LAYOUT_DIR) --unit $(UNIT) --period 2778 --corners WC BC \
	  > $(LAYOUT_DIR)/report.txt; rc=$$?; cat $(LAYOUT_DIR)/report.txt; \
	  tail -n 1 $(LAYOUT_DIR)/report.txt > $(LAYOUT_DIR)/verdict.txt; \
	  echo "$$(date -u +%FT%TZ) $$(git rev-parse --short HEAD) $$(cat $(LAYOUT_DIR)/verdict.txt)" >> $(LAYOUT_ROOT)/results.log; \
	  exit $$rc

# Setup paths under a tenth of the period after placement, at each corner
pnr-near:
	@mkdir -p $(LAYOUT_DIR)/near
	cd $(LAYOUT_DIR) && NEAR_ODB=3_place.odb NEAR_SDC=3_place.sdc NEAR_OUT=$(abspath $(LAYOUT_DIR))/near/place \
	  $(LAYOUT_FLOW_MAKE) run RUN_SCRIPT=$(abspath syn/layout/near_paths.tcl) RUN_LOG_NAME_STEM=near > near/near.log 2>&1; \
	  rc=$$?; tail -n 3 near/near.log; exit $$rc
