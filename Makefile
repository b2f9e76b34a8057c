SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all
export TMPDIR := /tmp

BUILD := build
RTL_F := rtl/svr.f
MACRO_F := dv/macros/svr_macros.f
BUILD_FILES := syn/svr_top_build.sv
# Shipped builds as name:top:Build parameter (none for the default)
BUILDS := default:svr_top: small:svr_top_build:1 layout:svr_top_build:2
# Longest first, because make starts them in this order
UNITS := ctx lock host code corr common fft acq rsmp rf dfe loop bus
JOBS ?= $(shell nproc)

.PHONY: all lint elab test test-units top-build test-top targets gate coverage formal mutants synth pnr model clean $(addprefix unit-,$(UNITS))

all: lint elab test

# LINT
lint:
	@mkdir -p $(BUILD)/lint
	@for entry in $(BUILDS); do \
	  IFS=: read build top param <<< "$$entry"; \
	  verilator --lint-only -Wall -F $(RTL_F) $(BUILD_FILES) --top-module $$top $${param:+-GBuild=$$param} \
	    > $(BUILD)/lint/verilator_$$build.log 2>&1 || { cat $(BUILD)/lint/verilator_$$build.log; exit 1; }; \
	  slang --quiet -F $(RTL_F) $(BUILD_FILES) --top $$top $${param:+-G Build=$$param} \
	    > $(BUILD)/lint/slang_$$build.log 2>&1 || { cat $(BUILD)/lint/slang_$$build.log; exit 1; }; \
	  echo "lint $$build build: verilator -Wall and slang clean"; \
	done
	@verilator --lint-only -Wall -F $(RTL_F) -F $(MACRO_F) +define+SVR_SRAM_MACROS $(BUILD_FILES) \
	  --top-module svr_top_build -GBuild=2 > $(BUILD)/lint/verilator_macros.log 2>&1 \
	  || { cat $(BUILD)/lint/verilator_macros.log; exit 1; }
	@echo "lint layout build with SRAM macros: verilator -Wall clean"

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	@yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl > /dev/null \
	  || { tail -30 $(BUILD)/elab/yosys.log; exit 1; }
	@echo "elab svr_top: no latch, combinational loop, undriven or multiply driven net"

# TESTS
# The top-level builds and runs and the unit tests go side by side, each under its own make
# -j, so each top-level run starts as soon as its build is done and the unit tests fill the
# gaps. The two lists do not share a job server, because the unit tests would otherwise hold
# the slots that the later top-level builds need. Each top-level build runs two compile jobs.
# Unit benches compile their C++ at -O1, because their runs are short and the compile takes
# most of their time.
TOP_JOBS ?= 7
UNIT_JOBS ?= 3

test:
	@$(MAKE) --no-print-directory -j$(UNIT_JOBS) test-units > >(sed 's/^/[unit] /') 2>&1 & units=$$!; \
	  top=0; $(MAKE) --no-print-directory -j$(TOP_JOBS) test-top || top=$$?; \
	  unit=0; wait $$units || unit=$$?; \
	  echo "top-level tests exit $$top, unit tests exit $$unit"; [ $$top = 0 ] && [ $$unit = 0 ]

test-units: $(addprefix unit-,$(UNITS)) model

$(addprefix unit-,$(UNITS)): unit-%:
	@mkdir -p $(BUILD)/times
	@start=$$(date +%s); status=0; $(MAKE) --no-print-directory -C dv/unit/$* test || status=$$?; \
	  echo "unit $* took $$(( $$(date +%s) - start )) s" | tee $(BUILD)/times/unit-$*.txt; exit $$status

# The reference model's own checks of its loop timing and notch settling
model:
	@$(MAKE) --no-print-directory -C dv/top/model selftest

top-build:
	$(MAKE) --no-print-directory -C dv/top build JOBS=2

test-top:
	$(MAKE) --no-print-directory -C dv/top test JOBS=2

# TARGET RUNS
# The requirements' lengths of the target runs, on the plain small build. They take
# hours and are not part of CI, which runs the short forms in make test.
# The kernel divides the cores between sessions before it looks at nice, so a run at
# nice 19 still takes a whole session's share beside CI. The recipe lowers the share of
# its own session to the least instead, so make targets wants a session of its own.
targets:
	@echo 19 > /proc/self/autogroup 2> /dev/null || true
	$(MAKE) --no-print-directory -j6 -C dv/top targets

# GATE LEVEL
gate:
	$(MAKE) --no-print-directory -C dv/gate all

# COVERAGE
# Merges the data files that the unit and top-level runs of the last make test left
# in the build folder. The mutant copies are left out.
COVERAGE := $(BUILD)/coverage

coverage:
	@mkdir -p $(COVERAGE)
	@find $(BUILD) -name '*.dat' -not -path '$(COVERAGE)/*' -not -path '$(BUILD)/mutants/*' \
	  -exec grep -l -m1 '^# SystemC::Coverage' {} + | sort > $(COVERAGE)/inputs.txt || true
	@[ -s $(COVERAGE)/inputs.txt ] || { echo "coverage: no coverage data under $(BUILD), run make test first"; exit 1; }
	@verilator_coverage --write $(COVERAGE)/merged.dat --write-info $(COVERAGE)/merged.info \
	  $$(cat $(COVERAGE)/inputs.txt) > $(COVERAGE)/merge.log 2>&1 || { cat $(COVERAGE)/merge.log; exit 1; }
	@echo "coverage of $$(wc -l < $(COVERAGE)/inputs.txt) runs:" \
	  "$$(grep -c '^$(BUILD)/top/' $(COVERAGE)/inputs.txt || true) top-level, the rest unit"
	@python3 scripts/coverage.py $(COVERAGE)/merged.dat --exclusions dv/coverage_exclusions.tsv \
	  --unreached dv/cover_unreached.tsv \
	  | tee $(COVERAGE)/report.txt

# FORMAL
formal:
	$(MAKE) --no-print-directory -C formal all

# MUTANTS
mutants:
	python3 scripts/mutants.py run --table dv/mutants/table.tsv --build $(BUILD)/mutants --jobs $(JOBS)

# IMPLEMENTATION
synth:
	$(MAKE) --no-print-directory -C syn synth

pnr:
	$(MAKE) --no-print-directory -C syn pnr

clean:
	rm -rf $(BUILD)
