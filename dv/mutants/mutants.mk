# Deliberate one-line RTL faults, each run on a copy against the test named in the table
MUTANT_JOBS ?= 3

mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS)
