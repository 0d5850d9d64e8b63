# LINE AND BRANCH COVERAGE, and the results of every bench row
JOBS   ?= $(shell nproc)
SEED   ?= 1
PYTHON ?= python3

.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage/run.py --variant stream,pkt --beams 1,4 --tiers 1,4 --seed $(SEED) --jobs $(JOBS) \
	    --random-start $(if $(TEST),--test $(TEST))
