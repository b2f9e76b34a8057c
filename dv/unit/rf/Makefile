ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/rf
THREADS ?= 8
SEED ?= 1
BIN := $(BUILD)/obj/svr_rf_check

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/tb/svr_tb_rf.f) dv/unit/rf/svr_rf_check.sv)

.PHONY: all test check mutant-build mutant-test

all: test

test:
	@passed=0; failed=0; for check in check; do \
	  if $(MAKE) --no-print-directory $$check; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

$(BIN): $(SOURCES)
	@mkdir -p $(@D)
	cd $(ROOT) && verilator --binary --timing --assert -O3 --timescale 1ns/1ps -j $(THREADS) -CFLAGS -O2 \
	  -f dv/tb/svr_tb_rf.f dv/unit/rf/svr_rf_check.sv --top-module svr_rf_check --Mdir $(@D) -o svr_rf_check \
	  > $(BUILD)/build.log 2>&1 || { tail -20 $(BUILD)/build.log; exit 1; }

check: $(BIN)
	@if $(BIN) +verilator+seed+$(SEED) +verilator+rand+reset+2 > $(BUILD)/check.log 2>&1 && grep -q "svr_rf_check: all checks passed" $(BUILD)/check.log; then \
	  echo "rf check passed"; \
	else \
	  grep -E "^FAIL|%Error|%Fatal" $(BUILD)/check.log | head -10; echo "rf check FAILED"; exit 1; \
	fi

# MUTANTS
mutant-build: $(BIN)

mutant-test: check
