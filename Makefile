# Flagler-LSU build targets

SHELL := /bin/bash
export TMPDIR := /tmp

.PHONY: all lint test elab ci builds model synth area pnr unit-synth module-synth filter-area mutants mutants-all formal formal-long coverage clean

# Targets of make ci, which start together and share the slots of one jobserver
CI_TARGETS := test mutants coverage formal lint elab
CI_JOBS ?= $(shell nproc)

all: lint elab test

lint:
	scripts/lint.sh

test:
	python3 dv/run_tests.py

elab:
	scripts/elab.sh

# Run the checks side by side. Every build, test, mutant row and proof takes a slot of the jobserver
# before it starts, so the cores are kept busy and never oversubscribed, and a build that two targets
# need is made once. Each line of output carries its target's name, every target runs even when
# another fails, and the run ends with the test runner's closing count.
ci:
	@mkdir -p build/ci; status=0; \
	  $(MAKE) --no-print-directory -k -j$(CI_JOBS) $(addprefix ci-,$(CI_TARGETS)) || status=1; \
	  for target in $(CI_TARGETS); do tail -n 1 build/ci/$$target.time 2>/dev/null || { echo "[$$target] no result"; status=1; }; done; \
	  grep -E '^[0-9]+ passed, [0-9]+ failed$$' build/ci/test.log | tail -n 1 | grep . || { echo "0 passed, 1 failed"; status=1; }; \
	  exit $$status

ci-%:
	@mkdir -p build/ci; start=$$SECONDS; $(MAKE) --no-print-directory $* 2>&1 | tee build/ci/$*.log | sed -u 's/^/[$*] /'; \
	  status=$${PIPESTATUS[0]}; echo "[$*] make $* took $$(( (SECONDS - start) / 60 )) min $$(( (SECONDS - start) % 60 )) s, exit $$status" | tee build/ci/$*.time; \
	  exit $$status

builds:
	python3 dv/run_tests.py --build-only

model:
	models/run_models.sh

synth:
	syn/run_synth.sh

area:
	syn/run_synth.sh --area-only

pnr:
	syn/run_pnr.sh

unit-synth:
	syn/run_pnr.sh --synth-only

module-synth:
	syn/module_synth.sh

filter-area:
	syn/filter_area.sh

mutants:
	python3 scripts/mutants.py run

mutants-all:
	python3 scripts/mutants.py run --all

formal:
	scripts/formal.sh ci

formal-long:
	FORMAL_TIMEOUT=$${FORMAL_TIMEOUT:-3600} scripts/formal.sh long

coverage:
	python3 scripts/coverage.py --jobs 4

clean:
	rm -rf build
