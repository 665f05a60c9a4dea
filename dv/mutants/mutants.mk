# Mutant runs: every row of dv/mutants/table.tsv, or the rows marked for CI

MUTANT_JOBS ?= $(shell nproc)

.PHONY: mutants mutants-ci

mutants:
	python3 dv/mutants/run.py -j $(MUTANT_JOBS)

mutants-ci:
	python3 dv/mutants/run.py --ci -j $(MUTANT_JOBS)
