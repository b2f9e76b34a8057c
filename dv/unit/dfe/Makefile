ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/dfe
SEED ?= 1
TESTS ?= regs retime slips dc blank quant quant_mean agc notch notch_two
SMALL_TESTS ?= $(TESTS)
THREADS ?= 4
COVERAGE := --coverage-line --coverage-user
RUNS := $(addprefix b2-,$(TESTS)) $(addprefix b1-,$(SMALL_TESTS))

RTL := rtl/svr_pkg.sv $(addprefix rtl/dfe/,$(shell cat $(ROOT)/rtl/dfe/svr_dfe.f))
TB := $(shell cat $(ROOT)/dv/tb/svr_tb_rf.f) dv/unit/dfe/svr_dfe_ref_pkg.sv dv/unit/dfe/svr_dfe_tb.sv
DEPS := $(addprefix $(ROOT)/,$(RTL) $(TB) rtl/dfe/svr_dfe.f)
SIM_FLAGS := --binary -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --timing --assert $(COVERAGE) -O2 -j $(THREADS) $(VERILATOR_EXTRA) -Wno-fatal --timescale 1ns/1ps --top-module svr_dfe_tb

.PHONY: all test lint run run_small mutant-build mutant-test $(RUNS)

all: test

test:
	@passed=0; failed=0; for check in lint $(RUNS); do \
	  if $(MAKE) --no-print-directory $$check; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# The package constants other units use are the only waiver
lint:
	@mkdir -p $(BUILD)
	cd $(ROOT) && verilator --lint-only -Wall -Wno-UNUSEDPARAM $(RTL) --top-module svr_dfe \
	  > $(BUILD)/lint_verilator.log 2>&1 || { cat $(BUILD)/lint_verilator.log; exit 1; }
	cd $(ROOT) && slang --quiet $(RTL) --top svr_dfe > $(BUILD)/lint_slang.log 2>&1 \
	  || { cat $(BUILD)/lint_slang.log; exit 1; }
	cd $(ROOT) && TMPDIR=/tmp yosys -q -l $(BUILD)/lint_yosys.log \
	  -p "read_slang $(RTL) --top svr_dfe; hierarchy -check -top svr_dfe; proc; check -assert" \
	  > /dev/null || { tail -20 $(BUILD)/lint_yosys.log; exit 1; }
	@echo "lint passed: verilator, slang, yosys"

$(BUILD)/obj2/svr_dfe_tb: $(DEPS)
	@mkdir -p $(BUILD)/obj2
	cd $(ROOT) && verilator $(SIM_FLAGS) -GBands=2 $(RTL) $(TB) -Mdir $(BUILD)/obj2 -o svr_dfe_tb \
	  > $(BUILD)/obj2/build.log 2>&1 || { tail -30 $(BUILD)/obj2/build.log; exit 1; }

$(BUILD)/obj1/svr_dfe_tb: $(DEPS)
	@mkdir -p $(BUILD)/obj1
	cd $(ROOT) && verilator $(SIM_FLAGS) -GBands=1 $(RTL) $(TB) -Mdir $(BUILD)/obj1 -o svr_dfe_tb \
	  > $(BUILD)/obj1/build.log 2>&1 || { tail -30 $(BUILD)/obj1/build.log; exit 1; }

# A run passes only on its PASS line, so a crash or a missing log fails
.SECONDEXPANSION:
$(RUNS): b%: $$(BUILD)/obj$$(firstword $$(subst -, ,$$*))/svr_dfe_tb
	@bands=$(firstword $(subst -, ,$*)); test=$(lastword $(subst -, ,$*)); log=$(BUILD)/$${bands}_$$test.log; \
	$< +test=$$test +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 +verilator+coverage+file+$${log%.log}.dat > $$log 2>&1; \
	if grep -q "^PASS $$test" $$log; then echo "PASS $$bands band(s) $$test"; \
	else grep -E "ERROR|FAIL|%Error|%Fatal" $$log | head -5; echo "FAIL $$bands band(s) $$test (see $$log)"; exit 1; fi

run: $(addprefix b2-,$(TESTS))

run_small: $(addprefix b1-,$(SMALL_TESTS))

# MUTANTS
mutant-build: $(BUILD)/obj2/svr_dfe_tb

mutant-test: run
