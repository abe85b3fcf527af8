# RAM wrapper model testbench

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build
OUT := $(BUILD)/unit/ram

SOURCES := $(ROOT)/rtl/common/trn_ram_sp256x64.v \
	$(ROOT)/rtl/common/trn_rf_128x64.v \
	$(ROOT)/dv/unit/ram/tb_ram.sv

# RTL coverage for make coverage, off with COVERAGE=0
COVERAGE ?= 1
COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line $(ROOT)/dv/tb/coverage.vlt)

.PHONY: run
run: $(OUT)/Vtb_ram
	@echo "running RAM model testbench"
	@$(OUT)/Vtb_ram +trn_ram_seed=7 +verilator+coverage+file+$(OUT)/coverage.dat

$(OUT)/Vtb_ram: $(SOURCES) $(ROOT)/dv/unit/ram/Makefile
	@echo "building RAM model testbench in $(OUT)"
	@mkdir -p $(OUT)
	@verilator $(COVERAGE_FLAGS) --binary --timing --assert -Wall -Wno-fatal -j 0 --timescale 1ns/1ps \
		--top-module tb_ram -I$(ROOT)/rtl/include -I$(ROOT)/rtl/common --Mdir $(OUT) \
		$(SOURCES) > $(OUT)/build.log 2>&1 || { cat $(OUT)/build.log; exit 1; }
