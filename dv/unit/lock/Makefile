ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/lock
SEEDS ?= 1 2 3
ENGINES ?= 3 16
# The 48-channel build runs shorter streams
SCALE.3 := 2
SCALE.16 := 1
THREADS ?= 4
COVERAGE := --coverage-line --coverage-user
RUNS := $(foreach engines,$(ENGINES),$(addprefix e$(engines)-,$(SEEDS)))

RTL := rtl/svr_pkg.sv rtl/common/svr_mul.sv rtl/common/svr_fifo.sv rtl/common/svr_rr_arb.sv \
  rtl/common/svr_ram_pkg.sv rtl/common/svr_ram_fill.sv rtl/common/svr_ram_2p.sv \
       $(addprefix rtl/lock/,$(shell cat $(ROOT)/rtl/lock/svr_lock.f))
SOURCES := $(RTL) dv/unit/lock/svr_lock_ref_pkg.sv dv/unit/lock/svr_lock_tb.sv

# The shared package holds parameters of every unit, so UNUSEDPARAM is
# waived for it as a whole.
LINT_FLAGS := --lint-only -Wall -Wno-UNUSEDPARAM
SIM_FLAGS := --binary -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --timing --assert $(COVERAGE) -O2 -j $(THREADS) $(VERILATOR_EXTRA) -Wno-fatal --top-module svr_lock_tb

.PHONY: all test lint run mutant-build mutant-test $(RUNS)

all: test

test:
	@passed=0; failed=0; for check in lint $(RUNS); do \
	  if $(MAKE) --no-print-directory $$check; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

lint:
	cd $(ROOT) && for engines in 1 2 3 16; do \
	  verilator $(LINT_FLAGS) -GEngines=$$engines $(RTL) dv/unit/lock/svr_lock_lint.sv \
	    --top-module svr_lock_lint || exit 1; \
	done
	cd $(ROOT) && verilator --lint-only -GEngines=3 $(SOURCES) --top-module svr_lock_tb
	cd $(ROOT) && slang -q $(RTL) --top svr_lock
	cd $(ROOT) && TMPDIR=/tmp yosys -q -p "read_slang $(RTL) --top svr_lock; \
	  hierarchy -top svr_lock; proc; check -assert"

$(BUILD)/obj_%/svr_lock_tb: $(addprefix $(ROOT)/,$(SOURCES))
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(SIM_FLAGS) -GEngines=$* $(SOURCES) -Mdir $(BUILD)/obj_$* \
	  -o svr_lock_tb > $(BUILD)/build_$*.log 2>&1 || { tail -20 $(BUILD)/build_$*.log; exit 1; }

run: $(RUNS)

.SECONDEXPANSION:
$(RUNS): e%: $$(BUILD)/obj_$$(firstword $$(subst -, ,$$*))/svr_lock_tb
	@engines=$(firstword $(subst -, ,$*)); seed=$(lastword $(subst -, ,$*)); \
	log=$(BUILD)/run_e$${engines}_s$$seed.log; \
	scale=$$( [ $$engines = 3 ] && echo $(SCALE.3) || echo $(SCALE.16) ); \
	if $< +seed=$$seed +scale=$$scale +verilator+seed+$$seed +verilator+rand+reset+2 \
	  +verilator+coverage+file+$${log%.log}.dat > $$log 2>&1 && grep -q "self-test PASSED" $$log; then \
	  echo "engines $$engines seed $$seed passed"; \
	else \
	  grep -E "ERROR|FAIL|Assertion|%Error" $$log | head -10; \
	  echo "engines $$engines seed $$seed FAILED"; exit 1; \
	fi

# MUTANTS
mutant-build: $(BUILD)/obj_3/svr_lock_tb

mutant-test: $(addprefix e3-,$(SEEDS))
