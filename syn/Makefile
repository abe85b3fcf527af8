# Synthesis, timing and layout with the OpenROAD flow

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD ?= build
FLOW_HOME ?= /opt/orfs/flow
CORES ?= $(shell nproc)

SYN_TOP ?= trn_rx
SYN_LIST ?= $(ROOT)/rtl/trn_rx_syn.f
SYN_OUT := $(abspath $(BUILD))/synth
PNR_OUT := $(abspath $(BUILD))/pnr
ALL_UNITS := trn_fe trn_acq trn_pac trn_sts trn_fpt trn_pld trn_seq
BUILT_UNITS := $(foreach unit,$(ALL_UNITS),$(if $(wildcard $(ROOT)/rtl/$(unit:trn_%=%)/$(unit).v),$(unit)))
UNITS ?= $(BUILT_UNITS)

# Module and instance pairs kept as separate modules in the netlist. The slang
# frontend names a kept module after its instance (trn_fe$trn_rx.u_fe), and the
# names reach the flow through a file because make would expand the dollar sign.
SYN_KEEP ?= $(if $(filter trn_rx,$(SYN_TOP)),$(foreach unit,$(BUILT_UNITS),$(unit):u_$(unit:trn_%=%)))

ORFS := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
	DESIGN_CONFIG=$(ROOT)/syn/config.mk SYN_LIST=$(abspath $(SYN_LIST)) NUM_CORES=$(CORES)

.PHONY: synth pnr

synth: $(abspath $(SYN_LIST))
	@echo "synth: $(SYN_TOP) from $(SYN_LIST) into $(SYN_OUT)"
	@mkdir -p $(SYN_OUT)
	@for pair in $(SYN_KEEP); do \
	  printf '%s$$%s.%s\n' "$${pair%%:*}" $(SYN_TOP) "$${pair#*:}"; \
	done > $(SYN_OUT)/keep_modules.txt
	@$(ORFS) DESIGN_NAME=$(SYN_TOP) SYN_KEEP_FILE=$(SYN_OUT)/keep_modules.txt \
	  WORK_HOME=$(SYN_OUT)/flow synth > $(SYN_OUT)/flow.log 2>&1 || \
	  { tail -n 40 $(SYN_OUT)/flow.log; echo "synth: FAIL, log in $(SYN_OUT)/flow.log"; exit 1; }
	@echo "synth: cells per module"
	@$(ORFS) DESIGN_NAME=$(SYN_TOP) WORK_HOME=$(SYN_OUT)/flow print-LIB_FILES | \
	  sed -n 's/^LIB_FILES: //p' > $(SYN_OUT)/libs.txt
	@test -s $(SYN_OUT)/libs.txt || { echo "synth: FAIL, no Liberty files from the flow"; exit 1; }
	@SYN_TOP=$(SYN_TOP) SYN_OUT=$(SYN_OUT) SYN_LIBS="$$(cat $(SYN_OUT)/libs.txt)" \
	  SYN_NETLIST=$(SYN_OUT)/flow/results/asap7/$(SYN_TOP)/base/1_2_yosys.v \
	  yosys -q -l $(SYN_OUT)/cells.log -c $(ROOT)/syn/cells.tcl > /dev/null
	@grep -E "^=== |^ +[0-9.E+]+ +[0-9.E+]* *cells$$|Chip area for (top )?module" $(SYN_OUT)/cells.txt
	@echo "synth: static timing at the slow corner"
	@SYN_TOP=$(SYN_TOP) SYN_OUT=$(SYN_OUT) SYN_LIBS="$$(cat $(SYN_OUT)/libs.txt)" \
	  SDC_FILE=$(ROOT)/syn/trn_rx.sdc \
	  SYN_NETLIST=$(SYN_OUT)/flow/results/asap7/$(SYN_TOP)/base/1_2_yosys.v \
	  sta -no_init -no_splash -exit $(ROOT)/syn/sta.tcl > $(SYN_OUT)/sta.log 2>&1 || \
	  { tail -n 40 $(SYN_OUT)/sta.log; echo "synth: FAIL, OpenSTA stopped"; exit 1; }
	@test -s $(SYN_OUT)/timing_summary.txt || { echo "synth: FAIL, no timing summary"; exit 1; }
	@cat $(SYN_OUT)/timing_summary.txt
	@echo "synth: reports in $(SYN_OUT)"

pnr:
	@$(if $(filter-out $(BUILT_UNITS),$(ALL_UNITS)),echo "pnr: not built yet: $(filter-out $(BUILT_UNITS),$(ALL_UNITS))")
	@for unit in $(UNITS); do \
	  echo "pnr: $$unit into $(PNR_OUT)/$$unit"; \
	  mkdir -p $(PNR_OUT)/$$unit; \
	  $(ORFS) DESIGN_NAME=$$unit WORK_HOME=$(PNR_OUT)/$$unit > $(PNR_OUT)/$$unit/flow.log 2>&1 || \
	    { tail -n 40 $(PNR_OUT)/$$unit/flow.log; echo "pnr: FAIL, $$unit stopped"; exit 1; }; \
	  python3 $(ROOT)/scripts/pnr_check.py --flow-home $(FLOW_HOME) $(PNR_OUT)/$$unit $$unit || exit 1; \
	done
