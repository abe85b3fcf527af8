# Top-level testbench build and runs

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(ROOT)/build
OUT := $(BUILD)/tb
MODEL := $(BUILD)/model
PYTHON ?= $(shell test -x $(BUILD)/venv/bin/python3 && echo $(BUILD)/venv/bin/python3 || echo python3)
SIM := $(OUT)/obj/Vtrn_tb

TB_SOURCES := $(ROOT)/dv/tb/trn_rx_port_checker.sv $(wildcard $(ROOT)/dv/checkers/*.sv) $(ROOT)/dv/tb/trn_tb_top.sv
TB_HEADERS := $(ROOT)/dv/tb/trn_tb_inject.svh $(ROOT)/dv/tb/trn_tb_force.svh $(ROOT)/dv/model/trn_model_dpi.svh
RTL_DEPS := $(wildcard $(ROOT)/rtl/*.f $(ROOT)/rtl/*.v $(ROOT)/rtl/*/*.v $(ROOT)/rtl/*/*.f $(ROOT)/rtl/include/*.vh)

VERILATOR_FLAGS := --binary --timing --assert --coverage-user -Wno-fatal -Wno-lint -Wno-style -j 4 \
	--x-assign unique --x-initial unique --timescale 1ns/1ps --top-module trn_tb_top \
	-CFLAGS -O1 -I$(ROOT)/rtl/include -I$(ROOT)/dv/model -I$(ROOT)/dv/tb \
	-LDFLAGS "-L$(MODEL) -ltrn_model -Wl,-rpath,$(MODEL)"

DUAL := $(BUILD)/tbdual/obj/Vtrn_tb_dual
DUAL_SOURCES := $(ROOT)/dv/tb/trn_rx_port_checker.sv $(wildcard $(ROOT)/dv/checkers/*.sv) $(ROOT)/dv/tb/trn_tb_dual.sv

.PHONY: build build-dual dual ci cover-points measure-acq measure-timing measure-sts measure-pld measure-cfo measure sweep-sts

build: $(SIM)

$(MODEL)/libtrn_model.so: $(wildcard $(ROOT)/dv/model/*.c $(ROOT)/dv/model/*.h)
	@sh $(ROOT)/dv/model/build.sh

$(SIM): $(TB_SOURCES) $(TB_HEADERS) $(RTL_DEPS) $(MODEL)/libtrn_model.so
	@echo "tb: building the top-level testbench in $(OUT)"
	@mkdir -p $(OUT)
	@cd $(ROOT) && verilator $(VERILATOR_FLAGS) --Mdir $(OUT)/obj -o Vtrn_tb \
		-f rtl/trn_rx_sim.f $(TB_SOURCES) > $(OUT)/build.log 2>&1 \
		|| { tail -40 $(OUT)/build.log; echo "tb: build failed, see $(OUT)/build.log"; exit 1; }
	@touch $(SIM)
	@echo "tb: build done"

build-dual: $(DUAL)

$(DUAL): $(DUAL_SOURCES) $(RTL_DEPS)
	@echo "tb: building the two-chain testbench in $(BUILD)/tbdual"
	@mkdir -p $(BUILD)/tbdual
	@cd $(ROOT) && verilator $(subst trn_tb_top,trn_tb_dual,$(VERILATOR_FLAGS)) --Mdir $(BUILD)/tbdual/obj \
		-o Vtrn_tb_dual -f rtl/trn_rx_sim.f $(DUAL_SOURCES) > $(BUILD)/tbdual/build.log 2>&1 \
		|| { tail -40 $(BUILD)/tbdual/build.log; echo "tb: build failed, see $(BUILD)/tbdual/build.log"; exit 1; }
	@touch $(DUAL)
	@echo "tb: build done"

dual: build-dual $(MODEL)/libtrn_model.so
	@cd $(ROOT) && $(PYTHON) dv/tb/run_dual.py

ci: build
	@cd $(ROOT) && $(PYTHON) dv/tb/run_case.py --set ci

cover-points:
	@cd $(ROOT) && $(PYTHON) dv/tb/cover_points.py --set ci

measure-acq: build
	@cd $(ROOT) && $(PYTHON) dv/tb/run_case.py --set measure-acq

measure-timing: build
	@cd $(ROOT) && $(PYTHON) dv/tb/run_case.py --set measure-timing

measure-sts: build
	@cd $(ROOT) && $(PYTHON) dv/tb/run_case.py --set measure-sts --jobs 4

measure-pld: build
	@cd $(ROOT) && $(PYTHON) dv/tb/run_case.py --set measure-pld

measure-cfo: build
	@cd $(ROOT) && $(PYTHON) dv/tb/run_case.py --set measure-cfo

measure: build
	@cd $(ROOT) && $(PYTHON) dv/tb/run_case.py --set measure-acq,measure-timing,measure-sts,measure-pld,measure-cfo --jobs 6

sweep-sts: build
	@cd $(ROOT) && nice $(PYTHON) dv/tb/run_case.py --set sweep-sts --jobs 2
