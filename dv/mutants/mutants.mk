# Deliberate one-line RTL faults, each run on a copy against the test named in the table
# Half a job per core, as each build runs two compiler jobs
MUTANT_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 1 ? n / 2 : 1 )))

mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS)
