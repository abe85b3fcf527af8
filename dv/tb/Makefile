# Top-level testbench build and runs

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(ROOT)/build
OUT := $(BUILD)/tb
MODEL := $(BUILD)/model
PYTHON ?= $(shell test -x $(BUILD)/venv/bin/python3 && echo $(BUILD)/venv/bin/python3 || echo python3)
SIM := $(OUT)/obj/Vtrn_tb

TB_SOURCES := $(ROOT)/dv/tb/trn_tb_script_pkg.sv $(ROOT)/dv/tb/trn_rx_port_checker.sv $(wildcard $(ROOT)/dv/checkers/*.sv) $(ROOT)/dv/tb/trn_tb_top.sv
TB_HEADERS := $(ROOT)/dv/tb/trn_tb_inject.svh $(ROOT)/dv/tb/trn_tb_force.svh $(ROOT)/dv/model/trn_model_dpi.svh \
	$(ROOT)/dv/tb/coverage.vlt
RTL_DEPS := $(wildcard $(ROOT)/rtl/*.f $(ROOT)/rtl/*.v $(ROOT)/rtl/*/*.v $(ROOT)/rtl/*/*.f $(ROOT)/rtl/include/*.vh)

# Code that runs once is compiled without optimization, because the coverage
# set-up is one function of some 20,000 calls that gcc -O1 takes over a
# quarter of an hour to compile.
VERILATOR_FLAGS := --binary --timing --assert --coverage-user -Wno-fatal -Wno-lint -Wno-style -j 4 \
	--x-assign unique --x-initial unique --timescale 1ns/1ps --top-module trn_tb_top \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" -I$(ROOT)/rtl/include -I$(ROOT)/dv/model -I$(ROOT)/dv/tb \
	-LDFLAGS "-L$(MODEL) -ltrn_model -Wl,-rpath,$(MODEL)"

DUAL := $(BUILD)/tbdual/obj/Vtrn_tb_dual
DUAL_SOURCES := $(ROOT)/dv/tb/trn_tb_script_pkg.sv $(ROOT)/dv/tb/trn_rx_port_checker.sv $(wildcard $(ROOT)/dv/checkers/*.sv) $(ROOT)/dv/tb/trn_tb_dual.sv

# Line and branch coverage of the RTL, on unless COVERAGE=0. Each run writes
# coverage.dat in its own case folder for make coverage.
COVERAGE ?= 1
ifeq ($(COVERAGE),1)
VERILATOR_FLAGS += --coverage-line $(ROOT)/dv/tb/coverage.vlt
endif

# Rebuild when the flags change, because make sees only file times
FLAGS_STAMP := $(OUT)/flags.txt
DUAL_FLAGS_STAMP := $(BUILD)/tbdual/flags.txt
$(shell mkdir -p $(OUT) $(BUILD)/tbdual; \
  for stamp in $(FLAGS_STAMP) $(DUAL_FLAGS_STAMP); do \
    echo '$(VERILATOR_FLAGS)' | cmp -s - $$stamp || echo '$(VERILATOR_FLAGS)' > $$stamp; \
  done)

.PHONY: build build-dual dual ci cover-points measure-acq measure-timing measure-sts measure-pld measure-cfo measure-recovery measure sweep-sts

build: $(SIM)

$(MODEL)/libtrn_model.so: $(wildcard $(ROOT)/dv/model/*.c $(ROOT)/dv/model/*.h)
	@sh $(ROOT)/dv/model/build.sh

$(SIM): $(TB_SOURCES) $(TB_HEADERS) $(RTL_DEPS) $(MODEL)/libtrn_model.so $(FLAGS_STAMP)
	@echo "tb: building the top-level testbench in $(OUT)"
	@mkdir -p $(OUT)
	@cd $(ROOT) && verilator $(VERILATOR_FLAGS) --Mdir $(OUT)/obj -o Vtrn_tb \
		-f rtl/trn_rx_sim.f $(TB_SOURCES) > $(OUT)/build.log 2>&1 \
		|| { tail -40 $(OUT)/build.log; echo "tb: build failed, see $(OUT)/build.log"; exit 1; }
	@touch $(SIM)
	@echo "tb: build done"

build-dual: $(DUAL)

$(DUAL): $(DUAL_SOURCES) $(RTL_DEPS) $(DUAL_FLAGS_STAMP) $(ROOT)/dv/tb/coverage.vlt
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

measure-recovery: build
	@cd $(ROOT) && $(PYTHON) dv/tb/run_case.py --set measure-recovery --jobs 2

measure: build
	@cd $(ROOT) && $(PYTHON) dv/tb/run_case.py --set measure-acq,measure-timing,measure-sts,measure-pld,measure-cfo,measure-recovery --jobs 6

sweep-sts: build
	@cd $(ROOT) && nice $(PYTHON) dv/tb/run_case.py --set sweep-sts --jobs 2
