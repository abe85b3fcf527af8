# SEC-DED unit testbench

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build
OUT := $(BUILD)/unit/secded

SOURCES := $(ROOT)/rtl/common/trn_secded_enc.v \
	$(ROOT)/rtl/common/trn_secded_dec.v \
	$(ROOT)/dv/checkers/trn_secded_checker.sv \
	$(ROOT)/dv/unit/secded/tb_secded.sv

# RTL coverage for make coverage, off with COVERAGE=0
COVERAGE ?= 1
COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line $(ROOT)/dv/tb/coverage.vlt)

.PHONY: run
run: $(OUT)/Vtb_secded
	@echo "running SEC-DED testbench"
	@$(OUT)/Vtb_secded +verilator+coverage+file+$(OUT)/coverage.dat

$(OUT)/Vtb_secded: $(SOURCES) $(ROOT)/dv/unit/secded/Makefile
	@echo "building SEC-DED testbench in $(OUT)"
	@mkdir -p $(OUT)
	@verilator $(COVERAGE_FLAGS) --binary --timing --assert -Wall -Wno-fatal -j 0 --timescale 1ns/1ps --top-module tb_secded \
		-I$(ROOT)/rtl/include -I$(ROOT)/rtl/common --Mdir $(OUT) \
		$(SOURCES) > $(OUT)/build.log 2>&1 || { cat $(OUT)/build.log; exit 1; }
