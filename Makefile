# Flagler-LSU build targets

SHELL := /bin/bash
export TMPDIR := /tmp

.PHONY: all lint test elab ci model synth area pnr mutants formal coverage clean

all: lint elab test

lint:
	scripts/lint.sh

test:
	python3 dv/run_tests.py

elab:
	scripts/elab.sh

ci: lint elab mutants formal coverage test

model:
	models/run_models.sh

synth:
	syn/run_synth.sh

area:
	syn/run_synth.sh --area-only

pnr:
	syn/run_pnr.sh

mutants:
	python3 scripts/mutants.py run

formal:
	scripts/formal.sh

coverage:
	python3 scripts/coverage.py --jobs 4

clean:
	rm -rf build
