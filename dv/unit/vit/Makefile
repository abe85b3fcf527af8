# Viterbi decoder unit testbench

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build
OUT := $(BUILD)/unittb/vit
MODEL := $(BUILD)/model
PYTHON ?= $(shell test -x $(BUILD)/venv/bin/python3 && echo $(BUILD)/venv/bin/python3 || echo python3)
SEEDS ?= 1 2 3

SOURCES := $(ROOT)/dv/checkers/trn_pld_vit_checker.sv $(ROOT)/dv/unit/vit/tb_pld_vit.sv
RTL := rtl/common/trn_rf_128x64.v rtl/pld/trn_pld_vit_acs.v rtl/pld/trn_pld_vit_metric.v \
	rtl/pld/trn_pld_vit_best.v rtl/pld/trn_pld_vit_trace.v rtl/pld/trn_pld_vit.v
RTL_DEPS := $(addprefix $(ROOT)/,$(RTL)) $(wildcard $(ROOT)/rtl/include/*.vh $(ROOT)/rtl/common/*.vh)

# RTL coverage for make coverage, off with COVERAGE=0
COVERAGE ?= 1
COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line $(ROOT)/dv/tb/coverage.vlt)

.PHONY: run build

build: $(OUT)/Vtb_pld_vit

$(MODEL)/libtrn_model.so: $(wildcard $(ROOT)/dv/model/*.c $(ROOT)/dv/model/*.h)
	@sh $(ROOT)/dv/model/build.sh

# Draw soft pairs for each seed, then run
run: $(OUT)/Vtb_pld_vit
	@for seed in $(SEEDS); do \
		echo "running Viterbi testbench, seed $$seed"; \
		$(PYTHON) $(ROOT)/dv/unit/vit/gen_pairs.py $(OUT)/pairs_$$seed.txt $$seed \
			|| { echo "FAIL unit_vit_pairs_s$$seed pair generation failed"; continue; }; \
		$(OUT)/Vtb_pld_vit +pairs=$(OUT)/pairs_$$seed.txt +seed=$$seed +verilator+seed+$$seed \
			+verilator+rand+reset+2 +verilator+coverage+file+$(OUT)/coverage_s$$seed.dat \
			|| echo "FAIL unit_vit_sim_s$$seed simulation exited with an error"; \
	done

$(OUT)/Vtb_pld_vit: $(SOURCES) $(RTL_DEPS) $(ROOT)/dv/model/trn_model_dpi.svh $(MODEL)/libtrn_model.so $(ROOT)/dv/unit/vit/Makefile
	@echo "building Viterbi testbench in $(OUT)"
	@mkdir -p $(OUT)
	@cd $(ROOT) && verilator $(COVERAGE_FLAGS) --binary --timing --assert -Wall -Wno-fatal -j 2 \
		--x-assign unique --x-initial unique --timescale 1ns/1ps --top-module tb_pld_vit \
		+incdir+rtl/include +incdir+rtl/common +incdir+dv/model $(RTL) \
		-CFLAGS -I$(ROOT)/dv/model -LDFLAGS "-L$(MODEL) -ltrn_model -Wl,-rpath,$(MODEL)" \
		--Mdir $(OUT) $(SOURCES) > $(OUT)/build.log 2>&1 || { tail -30 $(OUT)/build.log; exit 1; }
