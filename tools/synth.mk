# Synthesis at the slow corner (make synth), and the layout and gate-level
# targets that start from its netlist
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT ?= high
SYNTH_SDC ?= syn/ut_t2t.sdc
SYNTH_DEFINES ?= UT_RAM_MACROS
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR ?= $(PLATFORM_DIR)/lib/NLDM

# Slow-corner RVT cells, as the platform's WC corner reads them
SYNTH_LIBS ?= \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS ?= $(sort $(wildcard $(SYNTH_LIB_DIR)/fakeram*.lib $(SYNTH_LIB_DIR)/fakeregfile*.lib))

# The platform's own exclusions
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PHONY: synth

# Synthesis into folder $(1) with the defines $(2); exits with gatesyn's code
define synth_run
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 2; }
	@test -n "$(SYNTH_MACRO_LIBS)" || { echo "synth: no macro libraries in $(SYNTH_LIB_DIR)"; exit 2; }
	@mkdir -p $(1) && cd $(1) && rm -rf synth.log summary.txt results.txt estimate.txt endpoints.txt \
	  paths.txt cells.txt area.txt slack.txt stages $(TOP).v
	SYNTH_TOP=$(TOP) SYNTH_OUT=$(1) SYNTH_SDC=$(SYNTH_SDC) SYNTH_THREADS=$(SYNTH_THREADS) \
	SYNTH_EFFORT=$(SYNTH_EFFORT) SYNTH_STAGES=$(1)/stages \
	SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	SYNTH_LISTS="$(RTL_F) rtl/common/macros.f" SYNTH_DEFINES="$(2)" \
	  $(SYN) tools/synth.tcl > $(1)/synth.log 2>&1; \
	  rc=$$?; grep -E '^(Error|ERROR|Warning|Note: \[FLOW-04)' $(1)/synth.log; \
	  test $$rc -eq 0 || { echo "synth: synthesis exited with $$rc, see $(1)/synth.log"; exit 1; }
endef

synth:
	$(call synth_run,$(SYNTH_DIR),$(SYNTH_DEFINES))
	$(PYTHON) tools/synth_summary.py --dir $(SYNTH_DIR) --period 2778

include tools/layout.mk
include tools/gate_level.mk
