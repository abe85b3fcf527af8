# OpenROAD flow configuration, whole block or one unit

SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYN_LIST ?= $(SYN_ROOT)/rtl/trn_rx_syn.f

export PLATFORM = asap7
export DESIGN_NAME ?= trn_rx
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export VERILOG_FILES := $(shell python3 $(SYN_ROOT)/scripts/flist.py files $(SYN_LIST))
export VERILOG_DEFINES := $(shell python3 $(SYN_ROOT)/scripts/flist.py defines $(SYN_LIST))
export VERILOG_INCLUDE_DIRS := $(SYN_ROOT)/rtl/include $(shell python3 $(SYN_ROOT)/scripts/flist.py incdirs $(SYN_LIST))
export SDC_FILE = $(SYN_ROOT)/syn/trn_rx.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_KEEP_MODULES := $(if $(SYN_KEEP_FILE),$(shell cat $(SYN_KEEP_FILE)))
export ADDER_MAP_FILE :=

# RAM macros behind trn_ram_sp256x64 and trn_rf_128x64
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Hold repair margin in ps. The last hold repair runs on the parasitics
# estimated after global routing. At the pins of the register file macro in
# trn_pld the extracted parasitics of the detailed routes came out up to 22 ps
# worse than that estimate.
export HOLD_SLACK_MARGIN ?= 30

# The acquisition rho table is a 512 x 12 ROM, which maps to logic
export SYNTH_MEMORY_MAX_BITS ?= 8192
