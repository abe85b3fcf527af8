# CIR RAM pipeline unit testbench

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build
OUT := $(BUILD)/unittb/cirram
SEEDS ?= 1 2 3
JOBS ?= 4

CHECKERS := $(wildcard $(ROOT)/dv/checkers/trn_pac_checker.sv)
SOURCES := $(CHECKERS) $(ROOT)/dv/unit/cirram/tb_pac_cirram.sv
RTL_DEPS := $(wildcard $(ROOT)/rtl/pac/* $(ROOT)/rtl/common/* $(ROOT)/rtl/include/*.vh)

# RTL coverage for make coverage, off with COVERAGE=0
COVERAGE ?= 1
COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line $(ROOT)/dv/tb/coverage.vlt)

.PHONY: run build

build: $(OUT)/Vtb_pac_cirram

run: $(OUT)/Vtb_pac_cirram
	@sh $(ROOT)/dv/unit/cirram/run.sh $(OUT)/Vtb_pac_cirram $(OUT) $(SEEDS)

$(OUT)/Vtb_pac_cirram: $(SOURCES) $(RTL_DEPS) $(ROOT)/dv/unit/cirram/Makefile
	@echo "building CIR RAM pipeline testbench in $(OUT)"
	@mkdir -p $(OUT)
	@cd $(ROOT) && verilator $(COVERAGE_FLAGS) --binary --timing --assert -Wall -Wno-fatal -j $(JOBS) \
		--x-assign unique --x-initial unique --timescale 1ns/1ps --top-module tb_pac_cirram \
		+incdir+rtl/include +incdir+rtl/common -f rtl/pac/trn_pac.f -f rtl/common/trn_common.f \
		--Mdir $(OUT) $(SOURCES) > $(OUT)/build.log 2>&1 || { tail -30 $(OUT)/build.log; exit 1; }
