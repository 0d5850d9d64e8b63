# Commands of the simulator, synthesis, the router and the equivalence checker.

SIM_RUN           = poppy sim --seed $(SEED)
SIM_RANDOM_START  = --two-state=random:$(SEED) --two-state-module

ELAB_RUN          = gatesyn lint --rules chip --no-latches

PDK_LIBS          = $(PDK_ROOT)/ihp-sg13g2/libs.ref
STD_SLOW_LIB      = $(PDK_LIBS)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
STD_TECH_LEF      = $(PDK_LIBS)/sg13g2_stdcell/lef/sg13g2_tech.lef
STD_CELL_LEF      = $(PDK_LIBS)/sg13g2_stdcell/lef/sg13g2_stdcell.lef
SRAM_DIR          = $(PDK_LIBS)/sg13g2_sram
SRAM_MACROS       = RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist \
                    RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_256x32_c2_bm_bist \
                    RM_IHPSG13_1P_2048x64_c2_bm_bist RM_IHPSG13_2P_256x16_c2_bm_bist \
                    RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_512x16_c2_bm_bist \
                    RM_IHPSG13_2P_512x32_c2_bm_bist RM_IHPSG13_2P_1024x16_c2_bm_bist \
                    RM_IHPSG13_2P_1024x32_c2_bm_bist
SRAM_SLOW_LIBS    = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
SRAM_VERILOG      = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/verilog/$(m).v)

# Synthesis of one build: $(1) top, $(2) file list, $(3) parameters, $(4) netlist
SYNTH_RUN = gatesyn --top $(1) -f $(2) $(foreach p,$(3),-G $(p)) -D IGZ_SRAM_MACROS \
            $(foreach m,$(SRAM_MACROS),--blackbox $(m)) $(SRAM_VERILOG) \
            --lib $(STD_SLOW_LIB) $(foreach l,$(SRAM_SLOW_LIBS),--lib $(l)) \
            --lef $(STD_TECH_LEF) --lef $(STD_CELL_LEF) \
            --sdc syn/igz_frb.sdc --same-polarity --threads $(JOBS) -o $(4)

