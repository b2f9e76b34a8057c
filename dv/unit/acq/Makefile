ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/acq
export PYTHONDONTWRITEBYTECODE := 1
LOG2MAX ?= 13
SET ?= unit
SEED ?= 1
ONLY ?=
THREADS ?= 4
COVERAGE := --coverage-line --coverage-user

PKG := rtl/svr_pkg.sv
COMMON := $(addprefix rtl/common/,$(shell cat $(ROOT)/rtl/common/svr_common.f))
FFT := $(addprefix rtl/fft/,$(shell cat $(ROOT)/rtl/fft/svr_fft.f))
ACQ := $(addprefix rtl/acq/,$(shell cat $(ROOT)/rtl/acq/svr_acq.f))
TB := $(addprefix dv/unit/acq/,$(shell cat $(ROOT)/dv/unit/acq/svr_acq_tb.f))
RTL := $(PKG) $(COMMON) $(ACQ)
CHECK := python3 dv/unit/acq/check_acq.py

OBJ := $(BUILD)/obj$(LOG2MAX)
BIN := $(OBJ)/svr_acq_tb
RUN := $(BUILD)/$(SET)$(if $(ONLY),_$(ONLY))_$(LOG2MAX)_seed$(SEED)

.PHONY: all test lint run default mutant-build mutant-test

all: lint run

test:
	@passed=0; failed=0; for check in lint run; do \
	  if $(MAKE) --no-print-directory $$check; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# Every size is linted through the testbench with no waiver on the command line.
# The default build is also linted alone, and by slang and Yosys.
lint:
	@mkdir -p $(BUILD)
	@cd $(ROOT) && for size in 13 14 15; do \
	  verilator --lint-only -Wall -GLog2Max=$$size $(RTL) $(FFT) $(TB) \
	    --top-module svr_acq_tb > $(BUILD)/lint_tb_$$size.log 2>&1 || { cat $(BUILD)/lint_tb_$$size.log; exit 1; }; \
	done
	cd $(ROOT) && verilator --lint-only -Wall $(RTL) --top-module svr_acq \
	  > $(BUILD)/lint_verilator.log 2>&1 || { cat $(BUILD)/lint_verilator.log; exit 1; }
	cd $(ROOT) && slang --quiet $(RTL) --top svr_acq > $(BUILD)/lint_slang.log 2>&1 \
	  || { cat $(BUILD)/lint_slang.log; exit 1; }
	cd $(ROOT) && TMPDIR=/tmp yosys -q -l $(BUILD)/lint_yosys.log \
	  -p "read_slang $(RTL) --top svr_acq; hierarchy -check -top svr_acq; proc; check -assert" \
	  > /dev/null || { tail -20 $(BUILD)/lint_yosys.log; exit 1; }
	@echo "lint passed: verilator (unit, testbench at 13, 14, 15), slang, yosys"

$(BIN): $(addprefix $(ROOT)/,$(RTL) $(FFT) $(TB))
	@mkdir -p $(OBJ)
	cd $(ROOT) && verilator --binary -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --timing --assert $(COVERAGE) -O2 -j $(THREADS) $(VERILATOR_EXTRA) -Wno-fatal -Wno-lint -Wno-style \
	  -GLog2Max=$(LOG2MAX) $(RTL) $(FFT) $(TB) --top-module svr_acq_tb -Mdir $(OBJ) -o svr_acq_tb \
	  > $(OBJ)/build.log 2>&1 || { tail -20 $(OBJ)/build.log; exit 1; }

run: $(BIN)
	cd $(ROOT) && $(CHECK) gen $(RUN) --log2-max $(LOG2MAX) --set $(SET) --seed $(SEED) $(if $(ONLY),--only $(ONLY))
	cd $(ROOT) && $(BIN) +plan=$(RUN)/plan.txt +out=$(RUN)/sim +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(RUN)/coverage.dat \
	  > $(RUN)/run.log 2>&1 || { tail -20 $(RUN)/run.log; exit 1; }
	cd $(ROOT) && $(CHECK) check $(RUN) > $(RUN)/check.log; status=$$?; cat $(RUN)/check.log; exit $$status

# The search-time measurement at the shipped size
default:
	$(MAKE) run LOG2MAX=15 SET=default

# MUTANTS
mutant-build: $(BIN)

mutant-test: run
