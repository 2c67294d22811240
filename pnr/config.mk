# ============================================================================
# config.mk : layout settings of one unit of the two-slot build
# ============================================================================
# PNR_UNIT, PNR_UNIT_TOP and PNR_DIR come from the make target that runs the
# flow, which also places the unit's netlist and this folder's SDC as the
# flow's synthesis results.

export PLATFORM            = ihp-sg13g2
export DESIGN_NAME         = $(PNR_UNIT_TOP)
export DESIGN_NICKNAME     = $(PNR_UNIT)
export SDC_FILE            = $(PNR_DIR)/constraint.sdc

# ----------------------------------------------------------------------------
# Corners and margins
# ----------------------------------------------------------------------------
export CORNERS             = slow fast
export HOLD_SLACK_MARGIN   = 0.2
export SETUP_SLACK_MARGIN  = 0.1
export TNS_END_PERCENT     = 100

# Decap cells break rule M1.b of the kit's DRC deck
export FILL_CELLS          = sg13g2_fill_1 sg13g2_fill_2

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------
export PRE_CTS_TCL         = $(PNR_DIR)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
# The power ring needs a core of at least 100 um, 20 um inside the die.
export PLACE_DENSITY       = 0.58

ifneq ($(filter $(PNR_UNIT),fault rstsync),)
  export DIE_AREA          = 0 0 160 160
  export CORE_AREA         = 20 20 140 140
else ifeq ($(PNR_UNIT),glue)
  # A few gates, but 554 pins
  export DIE_AREA          = 0 0 200 200
  export CORE_AREA         = 20 20 180 180
else ifeq ($(PNR_UNIT),sched)
  # The scheduler's 3,286 pins need about 3 mm of die edge
  export DIE_AREA          = 0 0 900 900
  export CORE_AREA         = 20 20 880 880
else ifneq ($(PNR_UNIT),comb)
  export CORE_MARGIN       = 20
  export CORE_UTILIZATION  = 45
endif

# ----------------------------------------------------------------------------
# Context
# ----------------------------------------------------------------------------
# The context's clock tree reaches about 20,000 registers. Its port sits at
# the middle of the top edge (pins.tcl), from where the tree's insertion
# delay is shorter than from a corner: every input may change 0.2 ns after
# the edge, so the hold padding of each input path grows with that delay.
# The context repairs hold with a 0.1 ns margin, because the padding grows
# with the margin too, and the multiplier forwarding from mul_rsp_i to mul_o
# shares its input net with the register bank's capture flops.
ifeq ($(PNR_UNIT),ctx)
  export IO_CONSTRAINTS    = $(PNR_DIR)/pins.tcl
  export HOLD_SLACK_MARGIN = 0.1
endif

# The synchronizer's reset input is asynchronous and stays untimed
ifeq ($(PNR_UNIT),rstsync)
  export PNR_ASYNC_RESET   = 1
endif

# ----------------------------------------------------------------------------
# Table RAM macros
# ----------------------------------------------------------------------------
ifeq ($(PNR_UNIT),comb)
  SRAM_CELLS = RM_IHPSG13_1P_2048x64_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist \
               RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_4096x8_c3_bm_bist

  export ADDITIONAL_LEFS      = $(foreach cell,$(SRAM_CELLS),$(PLATFORM_DIR)/lef/$(cell).lef)
  export ADDITIONAL_GDS       = $(foreach cell,$(SRAM_CELLS),$(PLATFORM_DIR)/gds/$(cell).gds)
  export ADDITIONAL_SLOW_LIBS = $(foreach cell,$(SRAM_CELLS),$(PLATFORM_DIR)/lib/$(cell)_slow_1p08V_125C.lib)
  export ADDITIONAL_FAST_LIBS = $(foreach cell,$(SRAM_CELLS),$(PLATFORM_DIR)/lib/$(cell)_fast_1p32V_m55C.lib)
  export ADDITIONAL_TYP_LIBS  = $(foreach cell,$(SRAM_CELLS),$(PLATFORM_DIR)/lib/$(cell)_typ_1p20V_25C.lib)

  export PDN_TCL              = $(PNR_DIR)/pdn.tcl
  # Two columns of two lanes, each lane a 2048x64, a 512x64 and a 256x64
  # stacked (937 um), beside the parity macro
  export DIE_AREA             = 0 0 2200 2400
  export CORE_AREA            = 20 20 2180 2380
  export MACRO_PLACE_HALO     = 20 20
  export PLACE_DENSITY        = 0.40
  # The macros' data pins need 0.98 ns of hold at the slow corner, and a 0.2
  # ns repair margin left one of them 18 ps short after the final repairs
  export HOLD_SLACK_MARGIN    = 0.3
endif
