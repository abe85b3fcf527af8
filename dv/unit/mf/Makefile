# Matched filter unit testbench

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build
OUT := $(BUILD)/unittb/mf
SEEDS ?= 1 2 3

CHECKERS := $(wildcard $(ROOT)/dv/checkers/trn_acq_checker.sv)
SOURCES := $(ROOT)/dv/unit/thr/tb_thr_listing_pkg.sv $(CHECKERS) $(ROOT)/dv/unit/mf/tb_acq_mf.sv
RTL_DEPS := $(wildcard $(ROOT)/rtl/acq/* $(ROOT)/rtl/common/* $(ROOT)/rtl/include/*.vh)

# RTL coverage for make coverage, off with COVERAGE=0
COVERAGE ?= 1
JOBS ?= 4
COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line $(ROOT)/dv/tb/coverage.vlt)

.PHONY: run build

build: $(OUT)/Vtb_acq_mf

# Run each seed from its own random initial state
run: $(OUT)/Vtb_acq_mf
	@for seed in $(SEEDS); do \
		echo "running matched filter testbench, seed $$seed"; \
		$(OUT)/Vtb_acq_mf +seed=$$seed +spec=$(ROOT)/doc/acq.rst +verilator+seed+$$seed +verilator+rand+reset+2 \
			+verilator+coverage+file+$(OUT)/coverage_s$$seed.dat \
			|| { echo "FAIL unit_mf_run_s$$seed simulation exited with an error"; }; \
	done

$(OUT)/Vtb_acq_mf: $(SOURCES) $(RTL_DEPS) $(ROOT)/dv/unit/mf/Makefile
	@echo "building matched filter testbench in $(OUT)"
	@mkdir -p $(OUT)
	@cd $(ROOT) && verilator $(COVERAGE_FLAGS) --binary --timing --assert -Wall -Wno-fatal -j $(JOBS) \
		--x-assign unique --x-initial unique --timescale 1ns/1ps --top-module tb_acq_mf \
		+incdir+rtl/include +incdir+rtl/common -f rtl/acq/trn_acq.f -f rtl/common/trn_common.f \
		--Mdir $(OUT) $(SOURCES) > $(OUT)/build.log 2>&1 || { tail -30 $(OUT)/build.log; exit 1; }
