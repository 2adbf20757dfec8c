# RTL line, branch and cover-point coverage over the top-level, loop and unit tests
.PHONY: coverage
coverage:
	python3 dv/tests/coverage.py --jobs $(JOBS)
