# Deliberate one-line RTL faults, each run on a copy against the test named in the table
mutants:
	python3 dv/mutants/run.py
