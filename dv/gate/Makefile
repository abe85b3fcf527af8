# Gate-level runs of the synthesized netlist

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(ROOT)/build
FLOW_HOME ?= /opt/orfs/flow
FULL_NETLIST := $(BUILD)/synth/flow/results/asap7/trn_rx/base/1_2_yosys.v

# The whole netlist of make synth, or with GATE_UNIT the module of one unit
# taken from it, among the RTL of the other units
GATE_UNIT ?=
ifeq ($(GATE_UNIT),)
NETLIST ?= $(FULL_NETLIST)
RTL_FILES :=
OUT := $(BUILD)/gate/trn_rx
else
OUT := $(BUILD)/gate/$(GATE_UNIT)
NETLIST ?= $(OUT)/$(GATE_UNIT).v
RTL_FILES := $(filter-out $(ROOT)/rtl/$(GATE_UNIT:trn_%=%)/%,$(shell python3 $(ROOT)/scripts/flist.py files $(ROOT)/rtl/trn_rx_sim.f))
endif
PYTHON ?= $(shell test -x $(BUILD)/venv/bin/python3 && echo $(BUILD)/venv/bin/python3 || echo python3)
IVERILOG ?= /usr/local/bin/iverilog
VVP ?= /usr/local/bin/vvp

CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
COMB_CELLS := $(addprefix $(CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
	asap7sc7p5t_SIMPLE_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v)
SEQ_CELLS := $(CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v
MACROS := $(ROOT)/dv/gate/trn_gate_macros.v
GATE_CASE ?= $(ROOT)/dv/tests/cases/gate_clean.json

TB_SOURCES := $(ROOT)/dv/tb/trn_rx_port_checker.sv $(ROOT)/dv/tb/trn_tb_top.sv
VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -j 4 \
	--x-assign unique --x-initial unique --timescale 1ns/1ps --top-module trn_tb_top -I$(ROOT)/rtl/common \
	--output-split 20000 -DTRN_GATE -CFLAGS -O0 -I$(ROOT)/rtl/include -I$(ROOT)/dv/model -I$(ROOT)/dv/tb \
	-LDFLAGS "-L$(BUILD)/model -ltrn_model -Wl,-rpath,$(BUILD)/model"
SIM := $(OUT)/obj/Vtrn_tb

.PHONY: gate x frame netlist

gate: x frame

ifneq ($(GATE_UNIT),)
# Take the kept module of the unit, named after its instance, under the unit's name
$(OUT)/$(GATE_UNIT).v: $(FULL_NETLIST)
	@mkdir -p $(OUT)
	@awk -v unit=$(GATE_UNIT) 'index($$0, "module \\" unit "$$") == 1 { keep = 1; sub(/^module [^ ]+ /, "module " unit " ") } \
	  keep { print } keep && /^endmodule/ { keep = 0 }' $< > $@
	@grep -q "^module $(GATE_UNIT) " $@ || { rm -f $@; echo "gate: FAIL, no module of $(GATE_UNIT) in $<"; exit 1; }

netlist: $(NETLIST)
endif

netlist:
	@test -s $(NETLIST) || { echo "gate: FAIL, no netlist $(NETLIST), run make synth first"; exit 1; }
	@echo "gate: netlist $(NETLIST)$(if $(GATE_UNIT), among the RTL of the other units)"

# Reset from X in Icarus with the platform cell models
x: netlist
	@mkdir -p $(OUT)
	@echo "gate: compiling $(NETLIST) with $(IVERILOG)"
	@$(IVERILOG) -g2005 -DSYNTHESIS -I$(ROOT)/rtl/include -I$(ROOT)/rtl/common -o $(OUT)/x.vvp \
	  -s trn_gate_x_tb $(ROOT)/dv/gate/trn_gate_x_tb.v $(MACROS) $(COMB_CELLS) $(SEQ_CELLS) \
	  $(RTL_FILES) $(NETLIST) > $(OUT)/x_build.log 2>&1 || \
	  { tail -n 20 $(OUT)/x_build.log; echo "gate: x_reset FAIL, Icarus build failed"; exit 1; }
	@echo "gate: simulating reset from X"
	@$(VVP) -n $(OUT)/x.vvp > $(OUT)/x.log 2>&1; status=$$?; cat $(OUT)/x.log; \
	  [ $$status -eq 0 ] && grep -q "^gate: x_reset PASS" $(OUT)/x.log || \
	  { echo "gate: x_reset FAIL, log in $(OUT)/x.log"; exit 1; }

# One clean frame through the top-level testbench in Verilator
$(SIM): $(NETLIST) $(TB_SOURCES) $(ROOT)/dv/gate/trn_gate_seq_cells.v $(MACROS)
	@BUILD=$(BUILD) sh $(ROOT)/dv/model/build.sh
	@mkdir -p $(OUT)
	@echo "gate: building the testbench around $(NETLIST) in $(OUT)"
	@cd $(ROOT) && verilator $(VERILATOR_FLAGS) --Mdir $(OUT)/obj -o Vtrn_tb $(COMB_CELLS) \
	  dv/gate/trn_gate_seq_cells.v $(MACROS) $(RTL_FILES) $(NETLIST) $(TB_SOURCES) > $(OUT)/build.log 2>&1 || \
	  { tail -n 40 $(OUT)/build.log; echo "gate: frame FAIL, build failed, see $(OUT)/build.log"; exit 1; }
	@touch $(SIM)

frame: netlist $(SIM)
	@mkdir -p $(OUT)/run
	@ln -sfn $(BUILD)/model $(OUT)/run/model
	@echo "gate: running $(notdir $(GATE_CASE)) on the netlist"
	@cd $(ROOT) && BUILD=$(OUT)/run TRN_TB_SIM=$(SIM) $(PYTHON) dv/tb/run_case.py $(GATE_CASE) | \
	  tee $(OUT)/frame.log
	@grep -q "^PASS $(basename $(notdir $(GATE_CASE))) " $(OUT)/frame.log || \
	  { echo "gate: frame FAIL"; exit 1; }
	@echo "gate: frame PASS"
