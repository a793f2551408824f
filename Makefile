# Banksia-GNSS checks, tests and implementation runs

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
MAKEFLAGS += --no-builtin-rules

PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILD := build

TOP := bk_top
TOP_LIST := rtl/bk_top.f
WRAPPER_LIST := rtl/bk_wrappers.f
WRAPPERS := bk_sync bk_reset_sync bk_reset_stage bk_ram_1rw bk_ram_1r1w bk_async_fifo
TEST_SIZE := SLOTS_PER_LANE=4

# Test selection, passed to the bench driver
BENCH ?=
TESTCASE ?=
SEED ?= 1
export BENCH TESTCASE SEED

# The driver runs up to JOBS simulations at a time itself
PYTEST := $(PYTHON) -m pytest -p no:cacheprovider -q -rfExX
export JOBS

VERILATOR_LINT := verilator --quiet --lint-only -Wall rtl/lint.vlt
SLANG_LINT := slang -q -f rtl/slang.f

.PHONY: ci help check-sources lint lint-verilator lint-slang lint-wrappers test test-long test-times coverage coverage-report \
	format-check mutants mutants-draw clean

ci: lint elab test

help:
	@echo "make lint           the format check, then Verilator -Wall and slang on the product and test builds"
	@echo "make elab           synthesis elaboration: no latch, loop, undriven or multiply driven net"
	@echo "make test           every bench; BENCH=name TESTCASE=test SEED=n narrow it"
	@echo "make test-long      the same with the long tests that CI leaves out"
	@echo "make coverage       line and branch coverage of the benches"
	@echo "make coverage-report  the coverage report alone, after make test COVERAGE=1"
	@echo "make test-times     rewrites dv/test_times.tsv from the runs of make test COVERAGE=1"
	@echo "make format-check   reports Verilog files (RTL, testbenches, proofs) that the formatter would change"
	@echo "make mutants        runs the planted faults of dv/mutants/table.tsv"
	@echo "make formal         the SymbiYosys proofs of formal/"
	@echo "make mutants-draw   UNIT=bk_fe COUNT=2 BENCH=bench TEST=test adds faults to the table"
	@echo "make synth          full-size synthesis timed at the slow corner"
	@echo "make pnr            release layout check: every unit laid out and checked, then make equiv and make gate"
	@echo "make layout         synthesis, place and route and the layout checks alone; PNR_UNITS=bk_fe narrows it"
	@echo "make equiv          each routed netlist of make layout proved equal to its RTL"
	@echo "make gate           the test-size netlist from unknown state, and the pair test replayed on it"
	@echo "tools/README.rst names the tool behind each step"

# Source lists
check-sources:
	@status=0; \
	for list in $(TOP_LIST) $(WRAPPER_LIST); do \
	  for file in $$(sed -e 's#//.*##' -e 's/#.*//' "$$list"); do \
	    if [ ! -f "$$file" ]; then echo "$$list names $$file, which does not exist" >&2; status=1; fi; \
	  done; \
	done; \
	exit $$status

# Lint
lint: format-check lint-wrappers lint-verilator lint-slang

lint-verilator: check-sources
	$(VERILATOR_LINT) --top-module $(TOP) -f $(TOP_LIST)
	$(VERILATOR_LINT) --top-module $(TOP) -f $(TOP_LIST) -G$(TEST_SIZE)

lint-slang: check-sources
	$(SLANG_LINT) --top $(TOP) -f $(TOP_LIST)
	$(SLANG_LINT) --top $(TOP) -f $(TOP_LIST) -G $(TEST_SIZE)

# The wrappers at the sizes that map to macros too, as the product may not use every one
lint-wrappers: check-sources
	for top in $(WRAPPERS); do $(VERILATOR_LINT) --top-module $$top -f $(WRAPPER_LIST); done
	$(VERILATOR_LINT) --top-module bk_ram_1rw -f $(WRAPPER_LIST) -GWIDTH=34 -GDEPTH=1792
	$(VERILATOR_LINT) --top-module bk_ram_1r1w -f $(WRAPPER_LIST) -GWIDTH=168 -GDEPTH=28
	$(SLANG_LINT) $(addprefix --top ,$(WRAPPERS)) -f $(WRAPPER_LIST)

# Benches. COVERAGE=1 builds them with coverage into build/cov/, after clearing the runs of earlier
# coverage builds so that no stale run is merged.
test:
	$(if $(filter 1,$(COVERAGE)),rm -rf $(BUILD)/cov/*/runs)
	$(PYTEST) dv/test_benches.py

# The long tests too, which CI leaves out (each bench lists its own in long_tests)
test-long:
	LONG=1 $(PYTEST) dv/test_benches.py

# Test times that order the runs, from the last make test COVERAGE=1
test-times:
	$(PYTHON) dv/test_times.py

coverage:
	$(MAKE) --no-print-directory test COVERAGE=1
	$(MAKE) --no-print-directory coverage-report

# The report alone, over the runs that make test COVERAGE=1 left
coverage-report:
	$(PYTHON) dv/coverage_report.py --min $(or $(COVERAGE_MIN),90)

# Every Verilog and SystemVerilog file that ships: RTL, testbenches, proofs and the macro stubs
FORMAT_FILES = $(sort $(shell git ls-files '*.sv' '*.svh' '*.v' 2>/dev/null || find rtl dv formal syn -name '*.sv' -o -name '*.svh' -o -name '*.v'))

format-check:
	@command -v verible-verilog-format >/dev/null || { echo "format-check needs verible-verilog-format on PATH" >&2; exit 1; }
	@test -n "$(FORMAT_FILES)" || { echo "format-check found no files to check" >&2; exit 1; }
	@status=0; \
	for file in $(FORMAT_FILES); do \
	  verible-verilog-format --verify "$$file" >/dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; \
	exit $$status

# Planted faults, run on copies of rtl/. PRODUCT_RESULTS=build/cov takes the named tests' passes on the
# product from the coverage run, where it is newer than their sources, instead of running them again.
mutants:
	$(PYTHON) dv/mutants/mutants.py run --jobs $(JOBS) $(if $(PRODUCT_RESULTS),--product-results $(PRODUCT_RESULTS))

mutants-draw:
	$(PYTHON) dv/mutants/mutants.py draw --unit "$(UNIT)" --count "$(COUNT)" --bench "$(BENCH)" --test "$(TEST)"

clean:
	rm -rf $(BUILD)

# Synthesis, layout and the simulator-specific runs
include tools/tools.mk
include formal/formal.mk
