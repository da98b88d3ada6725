# one block of the receiver, from the hierarchical netlist of synthesis

export PLATFORM    = ihp-sg13g2
export DESIGN_NAME = $(LGN_BLOCK)
export DESIGN_NICKNAME = $(LGN_BLOCK)

export SYNTH_NETLIST_FILES = $(LGN_NETLIST)
export SDC_FILE = $(LGN_LAYOUT_DIR)/lgn_block.sdc

# two corners, with hold repaired to a margin at the fast one
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.0

# SRAM macros that the RAM wrapper can place
LGN_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
LGN_MACROS = \
  RM_IHPSG13_1P_64x64_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_256x32_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_1P_256x16_c2_bm_bist \
  RM_IHPSG13_1P_512x16_c2_bm_bist \
  RM_IHPSG13_1P_1024x16_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach m,$(LGN_MACROS),$(LGN_SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(LGN_MACROS),$(LGN_SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(LGN_MACROS),$(LGN_SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(LGN_MACROS),$(LGN_SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS       = $(foreach m,$(LGN_MACROS),$(LGN_SRAM_DIR)/gds/$(m).gds)

# floorplan; blocks of a few hundred cells get a fixed core, because the
# power ring needs a core of 100 um or more
ifeq ($(LGN_FIXED_CORE),1)
export DIE_AREA  = 0 0 190 190
export CORE_AREA = 25 25 165 165
else
export CORE_UTILIZATION = 35
endif
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(LGN_LAYOUT_DIR)/pdn.tcl

# filler cells alone, as decap cells break rule M1.b
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1

export TNS_END_PERCENT = 100
export SKIP_LAST_GASP = 1
