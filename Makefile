# Flagler-LSU build targets

SHELL := /bin/bash
export TMPDIR := /tmp

.PHONY: all lint test elab ci model synth area pnr filter-area mutants formal formal-long coverage clean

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

filter-area:
	syn/filter_area.sh

mutants:
	python3 scripts/mutants.py run

formal:
	scripts/formal.sh ci

formal-long:
	FORMAL_TIMEOUT=$${FORMAL_TIMEOUT:-3600} scripts/formal.sh long

coverage:
	python3 scripts/coverage.py --jobs 4

clean:
	rm -rf build
