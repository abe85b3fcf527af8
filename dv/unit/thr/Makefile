# Growth table unit testbench

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build
OUT := $(BUILD)/unittb/rho

SOURCES := $(ROOT)/rtl/acq/trn_acq_rho_rom.v $(ROOT)/dv/unit/rho/tb_acq_rho.sv

.PHONY: run build

build: $(OUT)/Vtb_acq_rho

run: $(OUT)/Vtb_acq_rho
	@echo "running growth table testbench"
	@$(OUT)/Vtb_acq_rho || echo "FAIL unit_rho_run simulation exited with an error"

$(OUT)/Vtb_acq_rho: $(SOURCES)
	@echo "building growth table testbench in $(OUT)"
	@mkdir -p $(OUT)
	@cd $(ROOT) && verilator --binary --timing -Wall -Wno-fatal -j 4 --timescale 1ns/1ps \
		--top-module tb_acq_rho --Mdir $(OUT) $(SOURCES) > $(OUT)/build.log 2>&1 \
		|| { tail -30 $(OUT)/build.log; exit 1; }
