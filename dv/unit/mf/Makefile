# Matched filter unit testbench

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build
OUT := $(BUILD)/unittb/mf
SEEDS ?= 1 2 3

CHECKERS := $(wildcard $(ROOT)/dv/checkers/trn_acq_checker.sv)
SOURCES := $(CHECKERS) $(ROOT)/dv/unit/mf/tb_acq_mf.sv
RTL_DEPS := $(wildcard $(ROOT)/rtl/acq/* $(ROOT)/rtl/common/* $(ROOT)/rtl/include/*.vh)

.PHONY: run build

build: $(OUT)/Vtb_acq_mf

# Run each seed from its own random initial state
run: $(OUT)/Vtb_acq_mf
	@for seed in $(SEEDS); do \
		echo "running matched filter testbench, seed $$seed"; \
		$(OUT)/Vtb_acq_mf +seed=$$seed +spec=$(ROOT)/doc/acq.rst +verilator+seed+$$seed +verilator+rand+reset+2 \
			|| { echo "FAIL unit_mf_run_s$$seed simulation exited with an error"; }; \
	done

$(OUT)/Vtb_acq_mf: $(SOURCES) $(RTL_DEPS)
	@echo "building matched filter testbench in $(OUT)"
	@mkdir -p $(OUT)
	@cd $(ROOT) && verilator --binary --timing --assert -Wall -Wno-fatal -j 4 \
		--x-assign unique --x-initial unique --timescale 1ns/1ps --top-module tb_acq_mf \
		+incdir+rtl/include +incdir+rtl/common -f rtl/acq/trn_acq.f -f rtl/common/trn_common.f \
		--Mdir $(OUT) $(SOURCES) > $(OUT)/build.log 2>&1 || { tail -30 $(OUT)/build.log; exit 1; }
