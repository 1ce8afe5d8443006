# =============================================================================
# Makefile : lint, test, elaboration and sign-off targets
# =============================================================================

SHELL := bash
.SHELLFLAGS := -euo pipefail -c

PYTHON ?= python3
VENV   ?= build/venv
PY     := $(VENV)/bin/python

UNITS      := reg evt pwe tsn lim bud seq acc cpm drp ddt vtr ldo sbx

# Each pytest worker builds and runs one simulator at a time. The count is
# capped at six so that parallel builds of the top level stay well inside the
# memory of the smallest machine.
TEST_JOBS  ?= $(shell n=$$(nproc); echo $$(( n < 6 ? n : 6 )))
MUTANT_JOBS ?= $(TEST_JOBS)
export MUTANT_JOBS
TOP_LIST   := rtl/pmc_top.f
UNIT_LISTS := $(wildcard $(foreach unit,$(UNITS),rtl/$(unit)/$(unit).f rtl/$(unit)/pmc_$(unit).f))

# COVERAGE=1 builds the simulators with line and branch points and records
# the cover points; CI runs the tests once that way and reports from their data
COVERAGE ?= 0

# cocotb takes COVERAGE in its environment as a request for Python coverage of
# the testbench, so a value given on the command line must not reach the tests
unexport COVERAGE

.PHONY: all ci venv lint test elab formal mutants model coverage coverage-report synth pnr gatesim target3 didt clean

all: lint test elab

# What CI runs. The proofs run beside the tests, because their time goes
# into a few long single-threaded jobs, and their report is printed once the
# tests have ended. Either one failing fails the run.
ci: lint | $(PY)
	mkdir -p build
	scripts/formal.sh > build/formal.log 2>&1 & formal=$$!; \
	status=0; $(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	wait $$formal || status=1; cat build/formal.log; \
	exit $$status
	$(MAKE) --no-print-directory elab mutants coverage-report

# ---- Python environment ---------------------------------------------------------

venv: $(PY)

$(PY):
	$(PYTHON) -m venv $(VENV)
	$(PY) -m pip install --disable-pip-version-check --quiet -r requirements.txt

# ---- CI targets -------------------------------------------------------------------

lint:
	scripts/lint.sh $(TOP_LIST) $(UNIT_LISTS)

# pytest exits non-zero when no test is collected, so an empty run fails too.
# Tests are handed out one at a time in the order that dv/conftest.py sets.
test: | $(PY)
	[[ $(COVERAGE) != 1 ]] || rm -rf build/coverage
	PMC_COVERAGE=$(COVERAGE) $(PY) -m pytest dv --rootdir=. -ra -o cache_dir=build/pytest_cache \
	  -n $(TEST_JOBS) --dist load --maxschedchunk 1 --junitxml=build/pytest.xml

coverage: COVERAGE = 1
coverage: test coverage-report

# reads the data that the last make test COVERAGE=1 left
coverage-report: | $(PY)
	$(PY) scripts/coverage.py

elab:
	scripts/elab.sh $(TOP_LIST) pmc_top

# ---- Sign-off targets -------------------------------------------------------------

formal:
	scripts/formal.sh

mutants: | $(PY)
	$(PY) scripts/mutants.py run

# Murphi models of the exchange protocols, each run to the end by Rumur
model:
	scripts/model.sh

synth:
	scripts/synth.sh

# unit layouts; PNR_UNITS picks units or modules of a unit
pnr:
	scripts/pnr.sh

# netlist tests on the netlist that make synth wrote: the reset test in
# Icarus, the functional tests in Verilator (PMC_NETLIST picks another netlist)
gatesim: | $(PY)
	$(PY) dv/gate/run_gate.py

# all six limit points; make test runs a reduced set
target3: | $(PY)
	status=0; \
	TARGET3_FULL=1 $(PY) -m pytest dv/loops/test_target3.py --rootdir=. -s -o cache_dir=build/pytest_cache || status=1; \
	$(PY) -m pytest dv/loops/top/loop_top_target3.py --rootdir=. -s -o cache_dir=build/pytest_cache || status=1; \
	exit $$status

# load steps on the cluster rail plant with prediction off and on, with the
# hint size and resonance sweeps; make test runs the one cluster step
didt: | $(PY)
	$(PY) -m pytest dv/loops/didt/didt_full.py --rootdir=. -s -o cache_dir=build/pytest_cache

# ---- Housekeeping -----------------------------------------------------------------

# The virtual environment is kept, because reinstalling it takes minutes
clean:
	[[ ! -d build ]] || find build -mindepth 1 -maxdepth 1 ! -path '$(VENV)' -exec rm -rf {} +

