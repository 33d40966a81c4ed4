SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

export TMPDIR := /tmp
export FLOW_HOME ?= /opt/orfs/flow

PYTHON ?= python3
JOBS ?= $(shell n=$$(nproc 2>/dev/null || echo 1); echo $$(( n < 4 ? n : 4 )))
SEED ?= 1
TESTS ?=
RUN_TESTS := $(PYTHON) scripts/run_tests.py --jobs $(JOBS) --seed $(SEED)

.PHONY: help lint elab test readout-full formal mutants mutants-ci synth power gate pnr coverage ci clean

help:
	@echo "targets: lint elab test test-<unit> readout-full formal mutants mutants-ci synth power gate pnr coverage ci clean"
	@echo "options: TESTS=\"<test> ...\" JOBS=<n> SEED=<n>"

lint:
	bash scripts/lint.sh

elab:
	bash scripts/elab.sh

test:
	$(RUN_TESTS) --tests "$(TESTS)"

test-%:
	$(RUN_TESTS) --tests "unit/$*"

# the two readout acceptance tests at 100,000 crossings instead of the CI length
readout-full:
	READOUT_CROSSINGS=100000 TEST_OUT=$${TEST_OUT:-build/readout_full} \
	  $(RUN_TESTS) --run-timeout 7200 --tests "top/readout top/readout_full_occupancy"

formal:
	JOBS=$(JOBS) bash scripts/formal.sh

mutants:
	@if [ ! -f scripts/mutants.py ]; then \
	  echo "error: scripts/mutants.py does not exist"; \
	  exit 1; \
	fi
	$(PYTHON) scripts/mutants.py --outdir build/mutants

# mutants of the units whose own testbench passed in the last make test
mutants-ci:
	@if [ -f scripts/mutants.py ]; then \
	  if [ ! -f build/test/passed_units.txt ]; then \
	    echo "error: build/test/passed_units.txt is missing, run make test first"; \
	    exit 1; \
	  fi; \
	  units=$$(cat build/test/passed_units.txt); \
	  if [ -z "$$units" ]; then \
	    echo "mutants: no unit testbench passed, so no unit is mutated"; \
	  else \
	    $(PYTHON) scripts/mutants.py --outdir build/mutants --units $$units; \
	  fi; \
	elif [ -n "$$(ls -A dv/mutants 2>/dev/null)" ]; then \
	  echo "error: dv/mutants holds a mutant table but scripts/mutants.py does not exist"; \
	  exit 1; \
	else \
	  echo "mutants: no mutant table exists yet"; \
	fi

synth:
	@if [ ! -f syn/synth.sh ]; then \
	  echo "error: syn/synth.sh does not exist"; \
	  exit 1; \
	fi
	bash syn/synth.sh

power:
	@if [ ! -f syn/power.sh ]; then \
	  echo "error: syn/power.sh does not exist"; \
	  exit 1; \
	fi
	bash syn/power.sh

gate:
	@if [ ! -f syn/gate.sh ]; then \
	  echo "error: syn/gate.sh does not exist"; \
	  exit 1; \
	fi
	bash syn/gate.sh

pnr:
	@if [ ! -f syn/pnr.sh ]; then \
	  echo "error: syn/pnr.sh does not exist"; \
	  exit 1; \
	fi
	bash syn/pnr.sh


# the tests are built again with coverage in build/cov, and a failed test fails the target after the report
COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt -f dv/coverage/cover.f

coverage:
	@status=0; \
	TEST_OUT=build/cov/test $(RUN_TESTS) --tests "$(TESTS)" --build-timeout 3600 --run-timeout 1200 \
	  --verilator-flags "$(COVERAGE_FLAGS)" || status=1; \
	$(PYTHON) scripts/coverage.py --tests build/cov/test --out build/coverage || status=1; \
	exit $$status

# every step runs so that one report shows all of them, the test line comes last
ci:
	@failed=""; \
	$(MAKE) --no-print-directory lint || failed="$$failed lint"; \
	$(MAKE) --no-print-directory test || failed="$$failed test"; \
	$(MAKE) --no-print-directory elab || failed="$$failed elab"; \
	case "$$failed" in \
	  *test*) echo "mutants-ci: not run because make test failed"; failed="$$failed mutants-ci";; \
	  *) $(MAKE) --no-print-directory mutants-ci || failed="$$failed mutants-ci";; \
	esac; \
	$(MAKE) --no-print-directory formal || failed="$$failed formal"; \
	echo; \
	if [ -n "$$failed" ]; then echo "ci failed:$$failed"; else echo "ci passed"; fi; \
	if [ -f build/formal/summary.txt ]; then tail -n 1 build/formal/summary.txt; fi; \
	if [ -f build/test/summary.txt ]; then tail -n 1 build/test/summary.txt; fi; \
	[ -z "$$failed" ]

clean:
	rm -rf build
