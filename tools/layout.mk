# Layout with the stock OpenROAD-flow-scripts run on laypnr, and equivalence
# of the routed netlist with eqcheck (make pnr, outside CI)
LAYOUT_INSTRUMENTS ?= 1024
LAYOUT_PAIRS ?= 256
LAYOUT_SIZE := i$(LAYOUT_INSTRUMENTS)_p$(LAYOUT_PAIRS)
LAYOUT_DIR ?= $(BUILD)/pnr/$(LAYOUT_SIZE)
LAYOUT_CONFIG ?= syn/layout/config.mk
LAYOUT_JOBS ?= $(shell nproc)
LAYOUT_FLOW = $(abspath $(LAYOUT_DIR))/flow
LAYOUT_RESULTS = $(LAYOUT_FLOW)/results/asap7/ut_t2t/base
LAYOUT_REPORTS = $(LAYOUT_FLOW)/reports/asap7/ut_t2t/base
LAYOUT_LOGS = $(LAYOUT_FLOW)/logs/asap7/ut_t2t/base
LAYOUT_STAGE ?= finish

# Sizes other than the full one reach the package as defines
ifeq ($(LAYOUT_SIZE),i1024_p256)
LAYOUT_DEFINES := UT_RAM_MACROS
else
LAYOUT_DEFINES := UT_RAM_MACROS UT_NUM_INSTRUMENTS=$(LAYOUT_INSTRUMENTS) UT_NUM_PAIRS=$(LAYOUT_PAIRS)
endif

# The flow on laypnr. The netlist and SDC are placed as the flow's synthesis
# results, and -o keeps the flow from running its own synthesis over them.
# The virtual clock of the port delays follows the clock tree's latency
# (layout_hooks.tcl).
LAYOUT_FLOW_VARS = DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) WORK_HOME=$(LAYOUT_FLOW) \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(LAYOUT_JOBS) \
  POST_FLOORPLAN_TCL=$(abspath tools/layout_hooks.tcl) \
  LAYOUT_NETLIST=$(abspath $(LAYOUT_DIR))/synth/$(TOP).v LAYOUT_SDC=$(abspath $(SYNTH_SDC))
LAYOUT_FLOW_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile $(LAYOUT_FLOW_VARS) \
  -o $(LAYOUT_RESULTS)/1_2_yosys.v -o $(LAYOUT_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-synth pnr-flow pnr-eqv pnr-report pnr-near

# Each step runs, and the report decides: a step that failed leaves a report
# or a result missing
pnr:
	$(MAKE) --no-print-directory pnr-synth
	-$(MAKE) --no-print-directory pnr-flow
	-$(MAKE) --no-print-directory pnr-eqv
	$(MAKE) --no-print-directory pnr-report

pnr-synth:
	$(call synth_run,$(abspath $(LAYOUT_DIR))/synth,$(LAYOUT_DEFINES))
	-$(PYTHON) tools/synth_summary.py --dir $(LAYOUT_DIR)/synth --period 2778

pnr-flow:
	@mkdir -p $(LAYOUT_RESULTS)
	cp $(LAYOUT_DIR)/synth/$(TOP).v $(LAYOUT_RESULTS)/1_2_yosys.v
	cp $(SYNTH_SDC) $(LAYOUT_RESULTS)/1_2_yosys.sdc
	cd $(LAYOUT_DIR) && $(LAYOUT_FLOW_MAKE) $(LAYOUT_STAGE) > flow.log 2>&1; \
	  rc=$$?; tail -n 5 flow.log; exit $$rc

# Routed netlist against the RTL. eqcheck refuses inputs in its own folder
# and paths through links, so its inputs lie one folder below it.
LAYOUT_EQV = $(abspath $(LAYOUT_DIR))/eqv
LAYOUT_EQV_WALL ?= 3600
pnr-eqv:
	@rm -rf $(LAYOUT_EQV) && mkdir -p $(LAYOUT_EQV)/in
	cp $(LAYOUT_RESULTS)/6_final.v $(LAYOUT_EQV)/in/routed.v
	$(SYN) ref --top $(TOP) $(addprefix -D,$(LAYOUT_DEFINES)) -f $(RTL_F) -f rtl/common/macros.f \
	  $(addprefix --lib ,$(SYNTH_MACRO_LIBS)) -o $(LAYOUT_EQV)/in/ref.v --findings $(LAYOUT_EQV)/in/ref.findings \
	  > $(LAYOUT_EQV)/ref.log 2>&1 || { tail -n 20 $(LAYOUT_EQV)/ref.log; echo 5 > $(LAYOUT_EQV)/rc; exit 1; }
	$(PYTHON) tools/eqv_job.py --out $(LAYOUT_EQV)/job.yaml --top $(TOP) --golden in/ref.v --netlist in/routed.v \
	  --hints $(abspath $(LAYOUT_DIR))/synth/stages --wall $(LAYOUT_EQV_WALL) --libs $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)
	cd $(LAYOUT_EQV) && $(EQV) --config job.yaml > eqv.log 2>&1; echo $$? > rc; \
	  tail -n 3 eqv.log; test $$(cat rc) -eq 0

pnr-report:
	$(PYTHON) syn/layout/layout_report.py --dir $(LAYOUT_DIR) --period 2778 --corners WC BC

# Setup paths under a tenth of the period after placement, at each corner
pnr-near:
	@mkdir -p $(LAYOUT_DIR)/near
	cd $(LAYOUT_DIR) && NEAR_ODB=3_place.odb NEAR_SDC=3_place.sdc NEAR_OUT=$(abspath $(LAYOUT_DIR))/near/place \
	  $(LAYOUT_FLOW_MAKE) run RUN_SCRIPT=$(abspath syn/layout/near_paths.tcl) RUN_LOG_NAME_STEM=near > near/near.log 2>&1; \
	  rc=$$?; tail -n 3 near/near.log; exit $$rc
