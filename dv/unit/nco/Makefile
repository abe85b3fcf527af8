# Front-end NCO unit testbench

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build
OUT := $(BUILD)/unittb/nco
SEEDS ?= 1 2 3
JOBS ?= 2

SOURCES := $(ROOT)/dv/unit/nco/tb_fe_nco.sv
RTL_DEPS := $(ROOT)/rtl/fe/trn_fe_nco.v $(wildcard $(ROOT)/rtl/include/*.vh)

# RTL coverage for make coverage, off with COVERAGE=0
COVERAGE ?= 1
COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line $(ROOT)/dv/tb/coverage.vlt)

.PHONY: run build

build: $(OUT)/Vtb_fe_nco

# Run each seed from its own random initial state
run: $(OUT)/Vtb_fe_nco
	@for seed in $(SEEDS); do \
		echo "running front-end NCO testbench, seed $$seed"; \
		$(OUT)/Vtb_fe_nco +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
			+verilator+coverage+file+$(OUT)/coverage_s$$seed.dat \
			|| echo "FAIL unit_nco_run_s$$seed simulation exited with an error"; \
	done

$(OUT)/Vtb_fe_nco: $(SOURCES) $(RTL_DEPS) $(ROOT)/dv/unit/nco/Makefile
	@echo "building front-end NCO testbench in $(OUT)"
	@mkdir -p $(OUT)
	@cd $(ROOT) && verilator $(COVERAGE_FLAGS) --binary --timing --assert -Wall -Wno-fatal -j $(JOBS) \
		--x-assign unique --x-initial unique --timescale 1ns/1ps --top-module tb_fe_nco \
		+incdir+rtl/include rtl/fe/trn_fe_nco.v \
		--Mdir $(OUT) $(SOURCES) > $(OUT)/build.log 2>&1 || { tail -30 $(OUT)/build.log; exit 1; }
