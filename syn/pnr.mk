# LAYOUT BUILD
PNR_DIR     = build/pnr/$(VARIANT)$(BUILD_TAG)
PNR_NETLIST = $(PNR_DIR)/synth/$(TOP).v
PNR_PROOF   = $(PNR_DIR)/synth
PNR_PROOF_HINTS = $(if $(SYNTH_CLOCK_GATE),$(PNR_PROOF)/hints,$(PNR_PROOF)/stages)
PNR_FLOW    = $(PNR_DIR)/flow
PNR_RESULTS = $(PNR_FLOW)/results/ihp-sg13g2/$(TOP)_layout/base

pnr:
	$(if $(wildcard $(FILES)),,$(error VARIANT=$(VARIANT) has no layout: its top $(TOP) is not written yet))
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)/synth
	@date +%s > $(PNR_DIR)/start
	$(call PNR_SYNTH_RUN,$(TOP),$(FILES),$(PARAMS_layout),$(PNR_NETLIST),$(PNR_PROOF)) \
	    2>&1 | tee $(PNR_DIR)/synth.log
	DESIGN_NAME=$(TOP) $(call PNR_FLOW_RUN,syn/config.mk,$(PNR_FLOW),$(PNR_NETLIST),finish) \
	    2>&1 | tee $(PNR_DIR)/flow.log
	DESIGN_NAME=$(TOP) $(call PNR_FLOW_RUN,syn/config.mk,$(PNR_FLOW),$(PNR_NETLIST), \
	    RUN_SCRIPT=$(abspath syn/hold_paths.tcl) RUN_LOG_NAME_STEM=4_hold_paths run) \
	    > $(PNR_DIR)/hold_paths.log 2>&1
	cp $(PNR_FLOW)/reports/ihp-sg13g2/$(TOP)_layout/base/4_hold_before_repair.txt $(PNR_DIR)/
	$(call EQUIV_RUN,$(TOP),$(FILES),$(PARAMS_layout),$(PNR_RESULTS)/6_final.v,$(PNR_PROOF_HINTS),$(PNR_DIR)/equiv) \
	    2>&1 | tee $(PNR_DIR)/equiv.log
	$(PYTHON) syn/pnr_summary.py $(PNR_FLOW) $(PNR_DIR)/start | tee $(PNR_DIR)/summary.txt
