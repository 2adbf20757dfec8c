# RTL line, branch and cover-point coverage over the top-level, loop and unit tests
JOBS ?= 2

.PHONY: coverage
coverage:
	python3 dv/tests/coverage.py --jobs $(JOBS)
