IGZ_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(DESIGN_CONFIG))))

export PLATFORM         = ihp-sg13g2
export DESIGN_NAME      ?= igz_frb_stream
export DESIGN_NICKNAME  = $(DESIGN_NAME)_layout

export SDC_FILE         = $(IGZ_SYN_DIR)/igz_frb.sdc

# SRAM MACROS
# Every macro the RAM wrappers can pick, so that each build finds its own
SRAM_LIB_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_LAYOUT     = RM_IHPSG13_1P_256x32_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist \
                  RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist \
                  RM_IHPSG13_1P_2048x64_c2_bm_bist \
                  RM_IHPSG13_2P_256x16_c2_bm_bist RM_IHPSG13_2P_256x32_c2_bm_bist \
                  RM_IHPSG13_2P_512x16_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist \
                  RM_IHPSG13_2P_1024x16_c2_bm_bist RM_IHPSG13_2P_1024x32_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_LAYOUT),$(SRAM_LIB_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_LAYOUT),$(SRAM_LIB_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_LAYOUT),$(SRAM_LIB_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_LAYOUT),$(SRAM_LIB_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_LAYOUT),$(SRAM_LIB_DIR)/lib/$(m)_typ_1p20V_25C.lib)

export CORNERS = slow fast

# FLOORPLAN
export DIE_AREA  = 0 0 3700 3700
export CORE_AREA = 40 40 3660 3660

export MACRO_PLACE_HALO     = 20 20
export MACRO_PLACEMENT_TCL  = $(IGZ_SYN_DIR)/macro_place.tcl
export PDN_TCL              = $(IGZ_SYN_DIR)/pdn.tcl

# Ports stay off the top and bottom edges, which the delay line banks line.
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*

# PLACEMENT AND ROUTING
export PLACE_DENSITY      = 0.60
# Hold repair aims 0.2 ns past the SDC's hold uncertainty, which is the
# sign-off margin. Extracted wires took back 0.1 to 0.19 ns of the repair's
# estimated hold slack in the layouts so far.
export HOLD_SLACK_MARGIN  = 0.2
export POST_CTS_TCL       = $(IGZ_SYN_DIR)/cts_hold.tcl

# Repairs aim 0.2 ns past the clock because extracted wires came out slower
# than the global route estimates, by up to 0.18 ns on long macro nets.
export SETUP_SLACK_MARGIN = 0.2

# Keep the placement just after the clock tree, so that the paths that need
# hold padding can be reported before repair changes them.
export CTS_SNAPSHOTS = 1

# SIGN-OFF FIGURES
export POST_FINAL_REPORT_TCL = $(IGZ_SYN_DIR)/signoff.tcl
