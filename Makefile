# Trnava-UWB receive baseband

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD ?= build
override BUILD := $(abspath $(BUILD))
export BUILD

TOP := trn_rx
SIM_LIST := rtl/trn_rx_sim.f
SYN_LIST := rtl/trn_rx_syn.f
COMMON_LIST := rtl/common/trn_common.f
INCLUDES := -Irtl/include

FLOW_HOME ?= /opt/orfs/flow
PLATFORM_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
MACRO_LIBS := $(PLATFORM_LIB)/fakeram_256x64.lib $(PLATFORM_LIB)/fakeregfile_128x64.lib
CELL_LIB := $(PLATFORM_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
MACRO_CELLS := fakeram_256x64 fakeregfile_128x64 ICGx1_ASAP7_75t_R
STUBS := $(BUILD)/lint/trn_macro_stubs.v

VERILATOR_LINT := verilator --lint-only --quiet -Wall scripts/verilator.vlt $(INCLUDES)
SLANG_LINT := slang -Wextra -Werror --error-limit 0 $(INCLUDES)

COMMON_MODULES := trn_rst_sync trn_clk_gate trn_ram_sp256x64 trn_rf_128x64 trn_secded_enc trn_secded_dec trn_slip_track

.PHONY: all lint lint-common lint-sim lint-syn elab test coverage cover-points formal mutants synth pnr gate clean

all: lint test elab

# Lint
lint: lint-common lint-sim lint-syn
	@echo "lint: PASS"

lint-common: $(STUBS)
	@echo "lint: common cells, behavioural and ASAP7 views"
	@for module in $(COMMON_MODULES); do \
	  $(VERILATOR_LINT) -f $(COMMON_LIST) --top-module $$module || exit 1; \
	  $(VERILATOR_LINT) -DTRN_ASAP7 $(STUBS) -f $(COMMON_LIST) --top-module $$module || exit 1; \
	done
	@$(SLANG_LINT) -q -f $(COMMON_LIST)
	@$(SLANG_LINT) -q -DTRN_ASAP7 $(STUBS) -f $(COMMON_LIST)

lint-sim: $(SIM_LIST)
	@echo "lint: simulation build $(SIM_LIST)"
	@$(VERILATOR_LINT) -f $(SIM_LIST) --top-module $(TOP)
	@$(SLANG_LINT) -q -f $(SIM_LIST) --top $(TOP)

lint-syn: $(SYN_LIST) $(STUBS)
	@echo "lint: synthesis build $(SYN_LIST)"
	@$(VERILATOR_LINT) $(STUBS) -f $(SYN_LIST) --top-module $(TOP)
	@$(SLANG_LINT) -q $(STUBS) -f $(SYN_LIST) --top $(TOP)

$(SIM_LIST) $(SYN_LIST):
	@echo "error: build list $@ is missing, so the shipped build cannot be checked"
	@exit 1

# Macro and cell views for lint, taken from the platform Liberty files
$(STUBS):
	@echo "lint: generating macro views in $@"
	@mkdir -p $(dir $@)
	@yosys -q -p "read_liberty -lib $(MACRO_LIBS) $(CELL_LIB); \
	  select $(addprefix =,$(MACRO_CELLS)); write_verilog -blackboxes -selected $@" \
	  > $(BUILD)/lint/stubs.log 2>&1 || { cat $(BUILD)/lint/stubs.log; exit 1; }
	@for cell in $(MACRO_CELLS); do \
	  grep -q "^module $$cell(" $@ || { echo "error: $$cell missing from $@"; rm -f $@; exit 1; }; \
	done

# Elaboration checks
ELAB_OUT := $(BUILD)/elab
ELAB_LIST ?= $(SYN_LIST)
ELAB_TOP ?= $(TOP)

elab: $(ELAB_LIST)
	@echo "elab: yosys read_slang of $(ELAB_LIST), top $(ELAB_TOP)"
	@rm -rf $(ELAB_OUT) && mkdir -p $(ELAB_OUT)
	@ELAB_TOP=$(ELAB_TOP) ELAB_FILE_LIST=$(ELAB_LIST) ELAB_OUT=$(ELAB_OUT) \
	  ELAB_LIBS="$(MACRO_LIBS) $(CELL_LIB)" \
	  yosys -q -l $(ELAB_OUT)/yosys.log -c scripts/elab.tcl > /dev/null 2>&1 || \
	  { echo "elab: yosys failed, see $(ELAB_OUT)/yosys.log"; grep -iE "error|warning" $(ELAB_OUT)/yosys.log | head -40; exit 1; }
	@python3 scripts/elab_check.py $(ELAB_OUT)

# Tests and coverage
test:
	@dv/run_tests.sh

# Coverage of the runs of the last make test, one result per unit
coverage:
	@dv/run_tests.sh "python3 scripts/coverage_report.py"

.PHONY: measure-acq measure-timing measure-sts measure-pld measure-cfo measure-recovery sweep-sts

# Test plan cover points, from the coverage data that the ci set leaves behind
cover-points:
	@$(MAKE) --no-print-directory -f dv/tb/Makefile cover-points

measure-acq measure-timing measure-sts measure-pld measure-cfo measure-recovery sweep-sts:
	@$(MAKE) --no-print-directory -f dv/tb/Makefile $@

# Formal proofs
FORMAL_DIR := dv/formal
FORMAL_OUT := $(BUILD)/formal
FORMAL_TASKS := trn_seq_fifo:prove trn_seq_fifo:cover trn_pld_vit_trace:prove trn_pld_vit_trace:cover \
  trn_seq_fsm_abort:prove trn_seq_fsm_abort:cover trn_seq_writer:prove trn_seq_writer:cover \
  trn_seq:prove trn_seq:cover trn_secded:prove trn_secded:cover trn_pac_leak:prove trn_pac_leak:cover \
  trn_pac_ports:prove trn_pac_ports:cover trn_pac_hold:prove trn_pac_hold:cover
FORMAL_TIMEOUT := 600

formal:
	@mkdir -p $(FORMAL_OUT)
	@failed=0; \
	for entry in $(FORMAL_TASKS); do \
	  proof=$${entry%%:*}; task=$${entry##*:}; log=$(FORMAL_OUT)/$${proof}_$$task.log; \
	  echo "formal: $$proof $$task"; \
	  start=$$(date +%s); \
	  ( cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_OUT)/$${proof}_$$task $$proof.sby $$task ) > $$log 2>&1; \
	  status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$status -eq 0 ] && grep -q "DONE (PASS, rc=0)" $$log; then \
	    echo "formal: $$proof $$task PASS in $$seconds s"; \
	  else \
	    echo "formal: $$proof $$task FAIL (status $$status) in $$seconds s, see $$log"; \
	    grep -E "failed|summary: .*(FAIL|UNKNOWN|ERROR)|DONE" $$log | tail -5; \
	    failed=1; \
	  fi; \
	done; \
	[ $$failed -eq 0 ] && echo "formal: PASS" || { echo "formal: FAIL"; exit 1; }

# Mutants
mutants:
	@scripts/mutants_run.sh

# Synthesis, timing and layout
synth:
	@$(MAKE) --no-print-directory -f syn/Makefile synth

pnr:
	@$(MAKE) --no-print-directory -f syn/Makefile pnr

# Gate-level runs of the netlist of make synth
gate:
	@$(MAKE) --no-print-directory -f dv/gate/Makefile gate

clean:
	rm -rf $(BUILD)
