# LINE AND BRANCH COVERAGE
JOBS   ?= $(shell nproc)
SEED   ?= 1
PYTHON ?= python3

.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage/run.py --variant stream,pkt --seed $(SEED) \
	    --jobs $(JOBS) --params "$(PARAMS_test)"
