# LAYOUT BUILD
PNR_DIR     = build/pnr/$(VARIANT)
PNR_NETLIST = $(PNR_DIR)/synth/$(TOP).v
PNR_STAGES  = $(PNR_DIR)/synth/stages
PNR_FLOW    = $(PNR_DIR)/flow
PNR_RESULTS = $(PNR_FLOW)/results/ihp-sg13g2/$(TOP)_layout/base

pnr:
	$(if $(wildcard $(FILES)),,$(error VARIANT=$(VARIANT) has no layout: its top $(TOP) is not written yet))
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)/synth
	@date +%s > $(PNR_DIR)/start
	$(call PNR_SYNTH_RUN,$(TOP),$(FILES),$(PARAMS_layout),$(PNR_NETLIST),$(PNR_STAGES)) \
	    2>&1 | tee $(PNR_DIR)/synth.log
	DESIGN_NAME=$(TOP) $(call PNR_FLOW_RUN,syn/config.mk,$(PNR_FLOW),$(PNR_NETLIST),finish) \
	    2>&1 | tee $(PNR_DIR)/flow.log
	$(call EQUIV_RUN,$(TOP),$(FILES),$(PARAMS_layout),$(PNR_RESULTS)/6_final.v,$(PNR_STAGES),$(PNR_DIR)/equiv) \
	    2>&1 | tee $(PNR_DIR)/equiv.log
	$(PYTHON) syn/pnr_summary.py $(PNR_FLOW) $(PNR_DIR)/start | tee $(PNR_DIR)/summary.txt
