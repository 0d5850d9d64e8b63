# LINE AND BRANCH COVERAGE
JOBS   ?= $(shell nproc)
SEED   ?= 1
PYTHON ?= python3

# Census builds of the single-beam and four-beam lists: test and test4
COVERAGE_PARAMS  = NCHAN=32 NDM_MAX=64
COVERAGE_PARAMS4 = NCHAN=32 NDM_MAX=128 BEAMS=4

.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage/run.py --variant stream,pkt --beams 1,4 --seed $(SEED) \
	    --jobs $(JOBS) --params "$(COVERAGE_PARAMS)" --params4 "$(COVERAGE_PARAMS4)"
