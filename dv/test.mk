JOBS ?= $(shell n=$$(nproc); if [ $$n -gt 6 ]; then echo 6; else echo $$n; fi)

.PHONY: test
test:
	python3 dv/tests/run.py --jobs $(JOBS)
