# Deliberate one-line RTL faults, each run on a copy against the test named in the table
# One row per core. The Verilator front end, the model and the simulation of a row run
# on one core, so with half a row per core the cores idled for most of the step.
MUTANT_JOBS ?= $(shell nproc)

mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS)
