# Flagler-LSU build targets

SHELL := /bin/bash
export TMPDIR := /tmp

.PHONY: all lint test elab ci model synth mutants formal coverage clean builds

# Targets of make ci, longest first, and how many of them run at once
CI_TARGETS := mutants test coverage formal lint elab
CI_PARALLEL ?= 4

all: lint elab test

lint:
	scripts/lint.sh

test:
	python3 dv/run_tests.py

elab:
	scripts/elab.sh

# Build the four top-level configurations once, then run the checks side by side. Each line of
# output carries its target's name, and every target runs even when another fails.
ci:
	-set -o pipefail; $(MAKE) --no-print-directory builds 2>&1 | sed -u 's/^/[builds] /'
	$(MAKE) --no-print-directory -k -j$(CI_PARALLEL) $(addprefix ci-,$(CI_TARGETS))

ci-%:
	@start=$$SECONDS; $(MAKE) --no-print-directory $* 2>&1 | sed -u 's/^/[$*] /'; \
	  status=$${PIPESTATUS[0]}; echo "[$*] make $* took $$(( (SECONDS - start) / 60 )) min $$(( (SECONDS - start) % 60 )) s, exit $$status"; \
	  exit $$status

builds:
	python3 dv/run_tests.py --build-only

model:
	models/run_models.sh

synth:
	syn/run_synth.sh

mutants:
	python3 scripts/mutants.py run

formal:
	scripts/formal.sh

coverage:
	python3 scripts/coverage.py --jobs 4

clean:
	rm -rf build
