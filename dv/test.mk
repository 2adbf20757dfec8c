# One job per core. COVERAGE=1 runs every case once with the coverage build, which
# gives the verdicts of make test and the coverage report of make coverage together.
JOBS ?= $(shell nproc)

.PHONY: test
test:
ifeq ($(COVERAGE),1)
	python3 dv/tests/coverage.py --all --jobs $(JOBS)
else
	python3 dv/tests/run.py --jobs $(JOBS)
endif
