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

# Gate-level simulation with the kit's functional cell and SRAM models, timing off
GLS_MODELS        = $(PDK_LIBS)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
                    $(PDK_LIBS)/sg13g2_stdcell/verilog/sg13g2_udp.v \
                    $(SRAM_DIR)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
                    $(SRAM_DIR)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
                    $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/verilog/$(m).v)
GLS_SIM_RUN       = $(SIM_RUN) --timescale 1ns/1ps -nospecify -DFUNCTIONAL \
                    $(addprefix -v ,$(GLS_MODELS))


# Synthesis of one build: $(1) top, $(2) file list, $(3) parameters, $(4) netlist.
# The reports go to the folder named like the netlist without its suffix.
# Register enables become the kit's clock gates, unless SYNTH_CLOCK_GATE is
# given empty on the command line.
SYNTH_CLOCK_GATE ?= sg13g2_lgcp_1
SYNTH_RUN = SYNTH_LIBS="$(STD_SLOW_LIB) $(SRAM_SLOW_LIBS)" \
            SYNTH_LEFS="$(STD_TECH_LEF) $(STD_CELL_LEF)" \
            SYNTH_SDC=syn/igz_frb.sdc SYNTH_THREADS=$(JOBS) \
            SYNTH_CLOCK_GATE=$(SYNTH_CLOCK_GATE) \
            gatesyn tools/synth.tcl $(1) $(2) $(4) $(basename $(4)) $(3)

# Worst setup slack of the synthesis estimate: $(1) report folder, $(2) top.
# It fails on a negative slack, and on a report it cannot read.
SYNTH_SLACK_CHECK = $(PYTHON) tools/synth_slack.py $(1)/estimate.txt syn/igz_frb.sdc $(2)

# Layout build. Synthesis keeps its inner stages and clock gate hints for the
# equivalence proof: $(5) is their folder.
PNR_OPENROAD      = /usr/local/bin/laypnr
PNR_SYNTH_RUN     = SYNTH_STAGES=$(5)/stages SYNTH_HINTS=$(5)/hints \
                    $(call SYNTH_RUN,$(1),$(2),$(3),$(4))

# The flow under OpenROAD-flow-scripts: $(1) config, $(2) work folder, $(3) netlist, $(4) target.
PNR_FLOW_RUN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
               OPENROAD_EXE=$(PNR_OPENROAD) SYNTH_NETLIST_FILES=$(abspath $(3)) \
               NUM_CORES=$(JOBS) $(4)

# Equivalence of a routed netlist: $(1) top, $(2) file list, $(3) parameters,
# $(4) netlist, $(5) hints or stages, $(6) proof folder.
EQUIV_RUN = tools/equiv.sh $(1) $(2) "$(3)" $(4) $(5) $(6) "$(STD_SLOW_LIB)" "$(SRAM_SLOW_LIBS)"
