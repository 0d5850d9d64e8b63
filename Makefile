# Iguazu-FRB build and test entry points

VARIANT ?= stream
BEAMS   ?= 1
TIERS   ?= 1
BUILD   ?= test
SEED    ?= 1
TEST    ?=
KINDS   ?=
JOBS    ?= $(shell nproc)
PYTHON  ?= python3

include tools/tools.mk
include dv/coverage/coverage.mk
include syn/pnr.mk
include dv/gls/gls.mk

SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -c

TOP_stream := igz_frb_stream
TOP_pkt    := igz_frb_pkt
TOP        := $(TOP_$(VARIANT))
FILES      := rtl/$(TOP).f

# Builds of one beam (full, layout, test), of four beams (full4, layout4,
# test4) or of four tiers on one beam (fullt, layoutt, testt)
ifeq ($(filter $(BEAMS),1 4),)
$(error BEAMS is 1 or 4)
endif
ifeq ($(filter $(TIERS),1 4),)
$(error TIERS is 1 or 4)
endif
ifeq ($(BEAMS)$(TIERS),11)
BUILD_TAG     :=
PARAMS_full   := NCHAN=256 NDM_MAX=1024
PARAMS_layout := NCHAN=64 NDM_MAX=256
PARAMS_test   := NCHAN=32 NDM_MAX=64
else ifeq ($(BEAMS)$(TIERS),41)
BUILD_TAG     := 4
PARAMS_full   := NCHAN=256 NDM_MAX=1024 BEAMS=4
PARAMS_layout := NCHAN=64 NDM_MAX=256 BEAMS=4
PARAMS_test   := NCHAN=32 NDM_MAX=128 BEAMS=4
else ifeq ($(BEAMS)$(TIERS),14)
BUILD_TAG     := t
PARAMS_full   := NCHAN=256 NDM_MAX=1024 TIERS=4
PARAMS_layout := NCHAN=64 NDM_MAX=256 TIERS=4
PARAMS_test   := NCHAN=32 NDM_MAX=64 TIERS=4
else
$(error BEAMS=4 with TIERS=4 is not a build)
endif
BUILDS        := full layout test

.PHONY: all test lint elab formal formal-long model targets1 targets4 targetst synth pnr mutants mutant-proofs coverage clean

all: lint test elab

# TESTS of one variant or of several, as in VARIANT=stream,pkt
test:
	$(PYTHON) dv/run_tests.py --sim "$(SIM_RUN)" --random-start "$(SIM_RANDOM_START)" \
	    --variant $(VARIANT) --beams $(BEAMS) $(if $(filter 4,$(TIERS)),--tiers $(TIERS)) \
	    --seed $(SEED) --jobs $(JOBS) $(if $(TEST),--test $(TEST)) $(if $(KINDS),--kinds $(KINDS))

# LINT, every shipped build
lint:
	@set -e; for build in $(BUILDS); do \
	    case $$build in full) p="$(PARAMS_full)";; layout) p="$(PARAMS_layout)";; *) p="$(PARAMS_test)";; esac; \
	    gp=""; for kv in $$p; do gp="$$gp -G$$kv"; done; \
	    echo "lint $(TOP) $${build}$(BUILD_TAG)"; \
	    verilator --lint-only -Wall -Wno-MULTITOP --top-module $(TOP) $$gp -f $(FILES); \
	    slang --top $(TOP) $$gp -f $(FILES) -q; \
	done

# ELABORATION: no latch, loop, undriven or multiply driven net
elab:
	@set -e; for build in $(BUILDS); do \
	    case $$build in full) p="$(PARAMS_full)";; layout) p="$(PARAMS_layout)";; *) p="$(PARAMS_test)";; esac; \
	    gp=""; for kv in $$p; do gp="$$gp -G $$kv"; done; \
	    echo "elab $(TOP) $${build}$(BUILD_TAG)"; \
	    $(ELAB_RUN) --top $(TOP) $$gp -f $(FILES); \
	done

# FORMAL PROOFS
# The jobs run side by side, and a failed job prints its log and fails the target.
# Jobs named *_long.sby take half an hour or more and run only under formal-long.
FORMAL_JOB = 'job={}; dir=build/formal/$$(basename $$job .sby); \
	     sby -f -d $$dir $$job > /dev/null 2>&1; code=$$?; \
	     echo "prove $$job: exit $$code"; \
	     [ $$code -eq 0 ] || tail -n 30 $$dir/logfile.txt; exit $$code'

formal:
	@ls dv/formal/*/*.sby | grep -v '_long\.sby$$' | xargs -P $(JOBS) -I{} sh -c $(FORMAL_JOB)

# DEEPER BOUNDED CHECKS (outside CI)
formal-long:
	@ls dv/formal/*/*_long.sby | xargs -P $(JOBS) -I{} sh -c $(FORMAL_JOB)

# MODEL TARGETS
model:
	PYTHONPATH=dv/model $(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests

# SINGLE-BEAM S/N TARGET on pulse seeds 1 to 10, and the short-stream draws (outside CI)
targets1:
	code=0; \
	for seed in 1 2 3 4 5 6 7 8 9 10; do \
	  PYTHONPATH=dv/model $(PYTHON) -m igz_model snr-target --seed $$seed --jobs $(JOBS) || code=1; \
	done; \
	PYTHONPATH=dv/model $(PYTHON) -m igz_model snr-draws --jobs $(JOBS) || code=1; \
	exit $$code

# FOUR-BEAM S/N AND RFI TARGETS on the model chain, every beam (outside CI)
# Run the RFI part even when the S/N part misses, so that one run gives both figures.
targets4:
	code=0; \
	PYTHONPATH=dv/model $(PYTHON) -m igz_model snr-target --beams 4 --jobs $(JOBS) || code=1; \
	PYTHONPATH=dv/model $(PYTHON) -m igz_model rfi-target --beams 4 || code=1; \
	exit $$code

# TIERED S/N AND RFI TARGETS on the model chain, every tier (outside CI)
targetst:
	code=0; \
	PYTHONPATH=dv/model $(PYTHON) -m igz_model snr-target --tiers 4 --jobs $(JOBS) || code=1; \
	PYTHONPATH=dv/model $(PYTHON) -m igz_model rfi-target --tiers 4 || code=1; \
	exit $$code

# FULL-SIZE SYNTHESIS, failing on negative estimated setup slack
synth:
	mkdir -p build/synth
	$(call SYNTH_RUN,$(TOP),$(FILES),$(PARAMS_full),build/synth/$(TOP)_full$(BUILD_TAG).v) \
	    2>&1 | tee build/synth/$(TOP)_full$(BUILD_TAG).log
	$(call SYNTH_SLACK_CHECK,build/synth/$(TOP)_full$(BUILD_TAG),$(TOP)) \
	    | tee build/synth/$(TOP)_full$(BUILD_TAG)_slack.txt

clean:
	rm -rf build

# PLANTED FAULTS, each on a copy of the RTL
mutants:
	$(PYTHON) dv/mutants/run.py --sim "$(SIM_RUN)" --random-start "$(SIM_RANDOM_START)" --jobs $(JOBS) \
	    $(if $(IDS),--ids $(IDS))

# EQUIVALENCE PROOFS OF THE PLANTED FAULTS THAT SURVIVE (outside CI, minutes each)
mutant-proofs:
	@set -e; grep -v '^#' dv/mutants/proved.txt | while read id job; do \
	    echo "prove $$id $$job"; \
	    eqy -f -j $(JOBS) -d build/proofs/$$id/$$(basename $$job .eqy) $$job; \
	done
