# ORFS design configuration for the unit layouts, selected with UNIT
export PLATFORM = asap7

UNIT ?= cfr_generator
PNR_DIR := $(realpath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(realpath $(PNR_DIR)/../../rtl)

export DESIGN_NICKNAME = $(UNIT)
WRAPPER = $(wildcard $(PNR_DIR)/mtp_pnr_$(UNIT).sv)

# The whole source list is read because slang elaborates only what the top uses.
export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(shell cat $(RTL_DIR)/mtp_dfe.f)) \
  $(WRAPPER)
export SDC_FILE = $(PNR_DIR)/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export ABC_CLOCK_PERIOD_IN_PS = 2713

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros
MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.20

# Units
# A unit whose ports are all packed is laid out as its own top, with the
# parameters of the four-chain build. The others go through a wrapper.
ifneq ($(WRAPPER),)
  export DESIGN_NAME = mtp_pnr_$(UNIT)
else
  export DESIGN_NAME = mtp_$(UNIT)
endif

ifeq ($(UNIT),dma)
  export VERILOG_TOP_PARAMS = NumChains 4
  export CORE_UTILIZATION = 45
endif

ifneq ($(filter cfg obs coef top_logic,$(UNIT)),)
  export VERILOG_TOP_PARAMS = NumChains 4
endif

ifeq ($(UNIT),top_logic)
  export SYNTH_CANONICALIZE_TCL = $(PNR_DIR)/keep_reset_tree.tcl
endif

# The eight capture macros are placed by hand in two columns whose pins face one
# channel, and the die is sized for them. Left to the macro placer, they formed one
# block, the repair after global routing put buffers inside it that detailed
# placement could not legalize (DPL-0036), and without that repair the write data
# pins of the macros missed hold at BC. The hold margin covers the change from the
# global routing estimate to the final extraction on these pins.
ifeq ($(UNIT),cap)
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 115.776 356.4
  export CORE_AREA = 2.16 2.16 113.616 354.24
  export MACRO_PLACEMENT_TCL = $(PNR_DIR)/cap_macros.tcl
  export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
  export HOLD_SLACK_MARGIN = 20
endif

# The alignment control top has 3,012 port bits, more pin places than the die of
# 40 % utilization has on its edges, so its core is made larger.
ifeq ($(UNIT),align_control)
  export CORE_UTILIZATION = 22
endif

# The first fp_i2f and dpd_hb layouts missed hold by 0.5 and 1.8 ps at WC on input
# ports, because the final extraction came out slightly faster than the estimate
# that the hold repair had brought to zero. The repair now aims for 10 ps.
ifneq ($(filter fp_i2f dpd_hb,$(UNIT)),)
  export HOLD_SLACK_MARGIN = 10
endif

# Five write-data pins of a pulse-store macro are fed from the store_wr input port
# through one buffer. The repair after global routing left them a few picoseconds,
# and the final extraction took those at BC, so the repair aims for 20 ps as in cap.
ifeq ($(UNIT),cfr_parts)
  export HOLD_SLACK_MARGIN = 20
endif

# The same holds for the read address of a coefficient store macro, fed from the
# coef_rd_chain input port, which missed hold at BC by 2.1 ps with no margin.
ifeq ($(UNIT),coef)
  export HOLD_SLACK_MARGIN = 20
endif

# The NCO quarter-wave tables (256 x 17) and the rsqrt seed table of the solver
# (256 x 34) are constant ROMs that map to logic. The RAM size check of the
# flow's synthesis counts them too, so we raise its limit where they occur.
ifneq ($(filter duc_nco adapt_solve solve_fp,$(UNIT)),)
  export SYNTH_MEMORY_MAX_BITS = 8704
endif
