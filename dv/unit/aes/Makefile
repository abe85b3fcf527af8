# AES core and polarity unit testbench

ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build
OUT := $(BUILD)/unittb/aes
PYTHON ?= $(shell test -x $(BUILD)/venv/bin/python3 && echo $(BUILD)/venv/bin/python3 || echo python3)
SEEDS ?= 1 2

SOURCES := $(ROOT)/dv/unit/aes/tb_sts_aes.sv
RTL_DEPS := $(wildcard $(ROOT)/rtl/sts/* $(ROOT)/rtl/include/*.vh)

# RTL coverage for make coverage, off with COVERAGE=0
COVERAGE ?= 1
COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line $(ROOT)/dv/tb/coverage.vlt)

.PHONY: run build

build: $(OUT)/Vtb_sts_aes

# Draw vectors from the cryptography package for each seed, then run
run: $(OUT)/Vtb_sts_aes
	@for seed in $(SEEDS); do \
		echo "running AES testbench, seed $$seed"; \
		$(PYTHON) $(ROOT)/dv/unit/aes/gen_vectors.py $(OUT)/vectors_$$seed.hex $$seed \
			|| { echo "FAIL unit_aes_s$$seed vector generation failed"; continue; }; \
		$(OUT)/Vtb_sts_aes +vectors=$(OUT)/vectors_$$seed.hex +seed=$$seed +verilator+seed+$$seed \
			+verilator+rand+reset+2 +verilator+coverage+file+$(OUT)/coverage_s$$seed.dat \
			|| echo "FAIL unit_aes_s$$seed simulation exited with an error"; \
	done

$(OUT)/Vtb_sts_aes: $(SOURCES) $(RTL_DEPS) $(ROOT)/dv/unit/aes/Makefile
	@echo "building AES testbench in $(OUT)"
	@mkdir -p $(OUT)
	@cd $(ROOT) && verilator $(COVERAGE_FLAGS) --binary --timing --assert -Wall -Wno-fatal -j 4 \
		--x-assign unique --x-initial unique --timescale 1ns/1ps --top-module tb_sts_aes \
		+incdir+rtl/include rtl/sts/trn_sts_sbox.v rtl/sts/trn_sts_aes_key.v \
		rtl/sts/trn_sts_aes_round.v rtl/sts/trn_sts_aes.v rtl/sts/trn_sts_pol.v \
		--Mdir $(OUT) $(SOURCES) > $(OUT)/build.log 2>&1 || { tail -30 $(OUT)/build.log; exit 1; }
