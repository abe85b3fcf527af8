# Threshold table unit testbench

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build
OUT := $(BUILD)/unittb/thr

SOURCES := $(ROOT)/dv/unit/thr/tb_thr_listing_pkg.sv $(ROOT)/rtl/acq/trn_acq_thr_rom.v $(ROOT)/dv/unit/thr/tb_acq_thr.sv

# RTL coverage for make coverage, off with COVERAGE=0
COVERAGE ?= 1
COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line $(ROOT)/dv/tb/coverage.vlt)

.PHONY: run build

build: $(OUT)/Vtb_acq_thr

run: $(OUT)/Vtb_acq_thr
	@echo "running threshold table testbench"
	@$(OUT)/Vtb_acq_thr +spec=$(ROOT)/doc/acq.rst +verilator+coverage+file+$(OUT)/coverage.dat || echo "FAIL unit_thr_run simulation exited with an error"

$(OUT)/Vtb_acq_thr: $(SOURCES) $(ROOT)/dv/unit/thr/Makefile
	@echo "building threshold table testbench in $(OUT)"
	@mkdir -p $(OUT)
	@cd $(ROOT) && verilator $(COVERAGE_FLAGS) --binary --timing -Wall -Wno-fatal -j 4 --timescale 1ns/1ps \
		--top-module tb_acq_thr --Mdir $(OUT) $(SOURCES) > $(OUT)/build.log 2>&1 \
		|| { tail -30 $(OUT)/build.log; exit 1; }
