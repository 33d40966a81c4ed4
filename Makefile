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

.PHONY: help lint elab test readout-full formal mutants mutants-ci synth power activity gate pnr coverage ci clean

help:
	@echo "targets: lint elab test test-<unit> readout-full formal mutants mutants-ci synth power activity gate pnr coverage ci clean"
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
MUTANT_OPTIONS ?=

mutants-ci:
	@if [ -f scripts/mutants.py ]; then \
	  passed=$${TEST_OUT:-build/test}/passed_units.txt; \
	  if [ ! -f $$passed ]; then \
	    echo "error: $$passed is missing, run make test first"; \
	    exit 1; \
	  fi; \
	  units=$$(cat $$passed); \
	  if [ -z "$$units" ]; then \
	    echo "mutants: no unit testbench passed, so no unit is mutated"; \
	  else \
	    $(PYTHON) scripts/mutants.py --outdir build/mutants $(MUTANT_OPTIONS) --units $$units; \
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

activity:
	bash dv/power/activity.sh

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


# the tests are built again with coverage in build/cov/test, and a failed test fails the target after the report
COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt -f dv/coverage/cover.f
COVERAGE_LIMITS := --build-timeout 3600 --run-timeout 1200

coverage:
	@status=0; \
	TEST_OUT=build/cov/test $(RUN_TESTS) --tests "$(TESTS)" $(COVERAGE_LIMITS) \
	  --verilator-flags "$(COVERAGE_FLAGS)" || status=1; \
	$(PYTHON) scripts/coverage.py --tests build/cov/test --out build/coverage || status=1; \
	exit $$status

# ci runs the proofs beside lint, elab and the simulation chain (test, coverage, mutants-ci). The
# cores are those of the machine unless JOBS is given, for example to leave room for other work.
# The simulations take about two thirds of the processor time, so they get two thirds of the
# cores and the proofs half, each rounded up. The sum exceeds the cores, so that neither side
# leaves a core idle once the other has ended. Memory caps both, with 4 GB kept for lint and
# elab, 2 GB for a proof job and 1.5 GB for a simulation job.
CORES := $(if $(filter command line environment,$(origin JOBS)),$(JOBS),$(shell nproc 2>/dev/null || echo 1))
MEMORY_GB := $(shell awk '/^MemTotal:/ { print int($$2 / 1048576) }' /proc/meminfo 2>/dev/null || echo 4)
CI_FORMAL_JOBS ?= $(shell n=$(CORES); m=$(MEMORY_GB); j=$$(( (n + 1) / 2 )); \
  k=$$(( (m - 4) / 4 )); j=$$(( j > k ? k : j )); echo $$(( j < 1 ? 1 : j )))
CI_TEST_JOBS ?= $(shell n=$(CORES); m=$(MEMORY_GB); j=$$(( (2 * n + 2) / 3 )); \
  k=$$(( (m - 4 - 2 * $(CI_FORMAL_JOBS)) * 2 / 3 )); j=$$(( j > k ? k : j )); echo $$(( j < 1 ? 1 : j )))
CI_OUT := build/ci

# $(call ci_phase,name,command) runs a phase into its log and records its result, its wall time
# and the processor time of every process it waited for
define ci_phase
start=$$SECONDS; result=passed; TIMEFORMAT='%U %S'; \
{ time { unset MAKEFLAGS MFLAGS; $(2); } >$(CI_OUT)/$(1).log 2>&1 </dev/null; } \
  2>$(CI_OUT)/$(1).cpu || result=failed; \
cpu=$$(awk 'NF == 2 { printf "%d", $$1 + $$2 }' $(CI_OUT)/$(1).cpu); \
echo "$$result $$((SECONDS - start)) $${cpu:-0}" >$(CI_OUT)/$(1).status; \
echo "== $(1) $$result in $$((SECONDS - start)) s, $${cpu:-0} s of processor time"; \
cat $(CI_OUT)/$(1).log
endef

.PHONY: ci-lint ci-elab ci-formal ci-simulation

ci-lint:
	@$(call ci_phase,lint,$(MAKE) --no-print-directory lint)

ci-elab:
	@$(call ci_phase,elab,$(MAKE) --no-print-directory elab)

ci-formal:
	@$(call ci_phase,formal,FORMAL_DEPTH=ci $(MAKE) --no-print-directory formal JOBS=$(CI_FORMAL_JOBS))

# the tests run on the coverage build, whose data the coverage report then reads, and the
# mutants are built the same way so that they find the test build in the compiler cache. The
# build limit is that of make coverage because instrumented builds are slower, the run limit
# stays that of make test. The object folders of passed testbenches are deleted to save disk,
# the mutants need only the compiler cache and the coverage report only the run folders.
ci-simulation:
	@$(call ci_phase,test,TEST_OUT=build/test $(PYTHON) scripts/run_tests.py --jobs $(CI_TEST_JOBS) \
	  --seed $(SEED) --build-timeout 3600 --verilator-flags "$(COVERAGE_FLAGS)" --remove-passed-builds)
	@$(call ci_phase,coverage,$(PYTHON) scripts/coverage.py --tests build/test --out build/coverage)
	@if grep -q '^passed' $(CI_OUT)/test.status; then \
	  $(call ci_phase,mutants-ci,TEST_OUT=build/test $(MAKE) --no-print-directory mutants-ci \
	    MUTANT_OPTIONS="--jobs $(CI_TEST_JOBS) --verilator-flags='$(COVERAGE_FLAGS)'"); \
	else \
	  echo "failed 0" >$(CI_OUT)/mutants-ci.status; \
	  echo "== mutants-ci not run because the tests failed"; \
	fi

# every phase runs so that one report shows all of them, a phase without a result has failed,
# and the test line comes last
CI_PHASES := lint elab test coverage mutants-ci formal

ci:
	@rm -rf $(CI_OUT); mkdir -p $(CI_OUT); \
	start=$$SECONDS; \
	echo "ci: $(CORES) cores, $(CI_FORMAL_JOBS) for the proofs and $(CI_TEST_JOBS) for the tests and mutants"; \
	$(MAKE) --no-print-directory -j4 --output-sync=recurse ci-simulation ci-formal ci-lint ci-elab || true; \
	failed=""; times=""; total=0; \
	for phase in $(CI_PHASES); do \
	  read -r result seconds cpu <$(CI_OUT)/$$phase.status 2>/dev/null || { result=failed; seconds=-; cpu=0; }; \
	  [ "$$result" = passed ] || failed="$$failed $$phase"; \
	  times="$$times $$phase $$seconds s ($${cpu:-0} s processor),"; \
	  total=$$((total + $${cpu:-0})); \
	done; \
	echo; \
	echo "ci phases:$${times%,}; $$((SECONDS - start)) s in all, $$total s of processor time"; \
	if [ -n "$$failed" ]; then echo "ci failed:$$failed"; else echo "ci passed"; fi; \
	if [ -f build/formal/summary.txt ]; then tail -n 1 build/formal/summary.txt; fi; \
	grep '^mutants:' $(CI_OUT)/mutants-ci.log 2>/dev/null | tail -n 1 || true; \
	if [ -f build/coverage/report.txt ]; then tail -n 1 build/coverage/report.txt; fi; \
	if [ -f build/test/summary.txt ]; then tail -n 1 build/test/summary.txt; fi; \
	[ -z "$$failed" ]

clean:
	rm -rf build
