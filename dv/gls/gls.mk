# GATE-LEVEL SIMULATION of the synthesized test build, started from unknown values
GLS_DIR         = build/gls/$(VARIANT)$(BUILD_TAG)
GLS_CASE_stream  = latency_decim1
GLS_CASE_pkt     = pkt_loss_decim1
GLS_CASE_stream4 = fb_interleave_fixed
GLS_CASE_streamt = tier_pulse_each
GLS_CASE        ?= $(GLS_CASE_$(VARIANT)$(BUILD_TAG))
GLS_NETLIST     = $(GLS_DIR)/synth/$(TOP).v
GLS_GATES       = $(GLS_DIR)/$(TOP)_gates.v
GLS_DEFINE      = +define+IGZ_VARIANT_$(shell echo $(VARIANT) | tr a-z A-Z) \
                  $(if $(filter 4,$(BEAMS)),+define+IGZ_BEAMS4) \
                  $(if $(filter 4,$(TIERS)),+define+IGZ_TIERS4)
GLS_FILES       = $(GLS_DEFINE) rtl/igz_pkg.sv dv/gls/$(TOP).sv $(GLS_GATES) -f dv/tb/files.f

.PHONY: gls
gls:
	$(if $(wildcard dv/gls/$(TOP).sv),,$(error VARIANT=$(VARIANT) has no gate-level bench))
	$(if $(GLS_CASE),,$(error VARIANT=$(VARIANT) BEAMS=$(BEAMS) TIERS=$(TIERS) has no gate-level case))
	rm -rf $(GLS_DIR)
	mkdir -p $(GLS_DIR)/synth
	$(call SYNTH_RUN,$(TOP),$(FILES),$(PARAMS_test),$(GLS_NETLIST)) 2>&1 | tee $(GLS_DIR)/synth.log
	sed 's/^module $(TOP)(/module $(TOP)_gates(/' $(GLS_NETLIST) > $(GLS_GATES)
	grep -q '^module $(TOP)_gates(' $(GLS_GATES)
# reset from unknown values
	$(GLS_SIM_RUN) $(GLS_FILES) dv/gls/tb_gls_reset.sv --top tb_gls_reset \
	    2>&1 | tee $(GLS_DIR)/reset.log
	grep -qx PASS $(GLS_DIR)/reset.log
# one top-level case
	PYTHONPATH=dv/model $(PYTHON) -m igz_model gen --case dv/tests/cases/$(GLS_CASE).json \
	    --variant $(VARIANT) --out $(GLS_DIR)/case | tee $(GLS_DIR)/case_gen.log
	$(GLS_SIM_RUN) $(GLS_FILES) --top tb_top +CASE=$(GLS_DIR)/case \
	    $$(cat $(GLS_DIR)/case/plusargs.txt 2>/dev/null) 2>&1 | tee $(GLS_DIR)/case.log
	grep -qx PASS $(GLS_DIR)/case.log
