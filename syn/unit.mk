# ASAP7 layout of one unit of tlr_top, named by UNIT

export PLATFORM = asap7
export UNIT ?= tlr_tx
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export TLR_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES = $(addprefix $(TLR_ROOT)/,$(shell sed -n 's/^\(rtl\/[^ ]*\.v\)$$/\1/p' $(TLR_ROOT)/rtl/tlr.f))
export VERILOG_INCLUDE_DIRS = $(TLR_ROOT)/rtl
export SDC_FILE = $(TLR_ROOT)/syn/unit.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# Add the SRAM macros of the replay buffer
ifeq ($(UNIT),tlr_rbuf)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Leave room for the macros' halos and the pin fan-out on their left edges
export CORE_UTILIZATION = 35
endif

# Repair hold to a margin, because routed parasitics take a few picoseconds
# off the slack that the repair leaves before detailed routing
export HOLD_SLACK_MARGIN ?= 15
