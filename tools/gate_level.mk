# Gate-level runs of the synthesized netlist in Poppy, with the kit's cell
# models and the macro models of syn/gl (outside CI)
GL_NETLIST ?= $(SYNTH_DIR)/$(TOP).v
GL_DIR ?= $(BUILD)/gl
GL_CELL_DIR ?= $(PLATFORM_DIR)/verilog/stdcell
GL_CELLS ?= $(wildcard $(GL_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GL_CELL_DIR)/empty.v
GL_SOURCES = rtl/pkg/ut_pkg.sv $(abspath $(GL_NETLIST)) syn/gl/ut_gl_macros.sv $(GL_CELLS)

# Four-state from X, without the cells' timing
GL_SIM_FLAGS ?= --seed $(SIM_SEED) --timescale 1ns/1ps -nospecify -DUT_GATE_LEVEL

.PHONY: gl gl-main gl-reset

gl: gl-reset gl-main

gl-main: tb-cases
	@test -f $(GL_NETLIST) || { echo "gl-main: no netlist at $(GL_NETLIST), run make synth"; exit 2; }
	@mkdir -p $(GL_DIR)/main_path
	$(SIM) $(addprefix $(CURDIR)/,$(filter-out /%,$(GL_SOURCES))) $(filter /%,$(GL_SOURCES)) \
	  -F $(TB_F) --top tb_top $(GL_SIM_FLAGS) +TEST=main_path +CASES=$(abspath $(TB_CASES)) \
	  > $(GL_DIR)/main_path/sim.log 2>&1; rc=$$?; tail -n 5 $(GL_DIR)/main_path/sim.log; \
	  test $$rc -eq 0 && grep -q "^TEST main_path PASSED" $(GL_DIR)/main_path/sim.log

gl-reset:
	@test -f $(GL_NETLIST) || { echo "gl-reset: no netlist at $(GL_NETLIST), run make synth"; exit 2; }
	@mkdir -p $(GL_DIR)/reset
	$(SIM) $(GL_SOURCES) syn/gl/tb_gl_reset.sv --top tb_gl_reset $(GL_SIM_FLAGS) \
	  > $(GL_DIR)/reset/sim.log 2>&1; rc=$$?; tail -n 5 $(GL_DIR)/reset/sim.log; \
	  test $$rc -eq 0 && grep -q "^TEST gl_reset PASSED" $(GL_DIR)/reset/sim.log
