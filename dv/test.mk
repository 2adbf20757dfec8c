JOBS ?= 2

.PHONY: test
test:
	python3 dv/tests/run.py --jobs $(JOBS)
