# Flagler-LSU build targets

SHELL := /bin/bash
export TMPDIR := /tmp

.PHONY: all lint test elab ci builds model synth area netlist-sim pnr unit-synth module-synth filter-area mutants mutants-all formal formal-long coverage coverage-from-test clean

# Targets of make ci, which share the slots of one jobserver
CI_TARGETS := builds test mutants coverage formal lint elab
CI_JOBS ?= $(shell nproc)

all: lint elab test

lint:
	scripts/lint.sh

test:
	python3 dv/run_tests.py

elab:
	scripts/elab.sh

# Run the checks under one jobserver. Every build, test, mutant row and proof takes a slot of it
# before it starts, so the cores are kept busy and never oversubscribed, and a build that two targets
# need is made once. Each line of output carries its target's name, every target runs even when
# another fails, and the run ends with its wall and CPU time and the test runner's closing count.
# Every job adds its CPU time to build/ci/jobs.tsv, and scripts/ci_times.py prints the table.
ci:
	@rm -rf build/ci; mkdir -p build/ci; date +%s >build/ci/start; status=0; \
	  FLG_CPU_LEDGER=$(CURDIR)/build/ci/jobs.tsv /usr/bin/time -f "%e %U %S" -o build/ci/total.cpu \
	    $(MAKE) --no-print-directory -k -j$(CI_JOBS) $(addprefix ci-,$(CI_TARGETS)) || status=1; \
	  for target in $(CI_TARGETS); do \
	    tail -n 1 build/ci/$$target.time 2>/dev/null || { echo "[$$target] no result"; status=1; continue; }; \
	    grep -q ', exit 0$$' build/ci/$$target.time || status=1; \
	  done; \
	  python3 scripts/ci_times.py build/ci $(CI_TARGETS) || status=1; \
	  grep -E '^[0-9]+ passed, [0-9]+ failed$$' build/ci/test.log | tail -n 1 | grep . || { echo "0 passed, 1 failed"; status=1; }; \
	  exit $$status

# Make the five builds first, beside lint and elab, so that the multi-hart compiles get every free
# slot instead of one each among the tests, rows and proofs
ci-test ci-mutants ci-formal: | ci-builds

# Coverage in make ci merges the files of the test run, which ran every coverage test on the same builds
ci-coverage: | ci-test
CI_RUN_coverage := coverage-from-test

# A failed target is recorded in its .time file and does not stop the targets that wait for it
ci-%:
	@start=$$SECONDS; FLG_CPU_TARGET=$* /usr/bin/time -f "%e %U %S" -o build/ci/$*.cpu \
	    $(MAKE) --no-print-directory $(or $(CI_RUN_$*),$*) 2>&1 | tee build/ci/$*.log | sed -u 's/^/[$*] /'; \
	  status=$${PIPESTATUS[0]}; echo "[$*] make $* took $$(( (SECONDS - start) / 60 )) min $$(( (SECONDS - start) % 60 )) s, exit $$status" | tee build/ci/$*.time

builds:
	python3 dv/run_tests.py --build-only

model:
	models/run_models.sh

# Synthesize every unit and the top in flow runs of their own, join the netlists and time the block
synth:
	syn/run_synth.sh

area:
	syn/run_synth.sh --area-only

# Simulate the joined netlist of make synth, outside CI
netlist-sim:
	python3 syn/netlist_sim.py $(NETLIST_SIM_ARGS)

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

coverage-from-test:
	python3 scripts/coverage.py --test-log build/ci/test.log

clean:
	rm -rf build
