# RTL line, branch and cover-point coverage over the top-level, loop and unit tests
JOBS ?= $(shell n=$$(nproc); if [ $$n -gt 6 ]; then echo 6; else echo $$n; fi)

.PHONY: coverage
coverage:
	python3 dv/tests/coverage.py --jobs $(JOBS)
