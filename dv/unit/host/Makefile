ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/host
SEEDS ?= 1 2 3 4 5
# 0 is the small build, 1 the default build
BUILDS ?= 0 1
TESTS ?= all
THREADS ?= 4
COVERAGE := --coverage-line --coverage-user
RUNS := $(foreach build,$(BUILDS),$(foreach test,$(TESTS),$(addprefix b$(build)-$(test)-,$(SEEDS))))

RTL := rtl/svr_pkg.sv \
  rtl/common/svr_ram_pkg.sv rtl/common/svr_ram_fill.sv rtl/common/svr_ram_2p.sv \
  $(addprefix rtl/host/,$(shell cat $(ROOT)/rtl/host/svr_host.f))
TB := $(shell cat $(ROOT)/dv/tb/svr_tb_bus.f) dv/unit/host/svr_host_tb_pkg.sv \
      dv/unit/host/svr_host_unit_stub.sv dv/unit/host/svr_host_tb.sv
SIM_FLAGS := --binary -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --timing --assert $(COVERAGE) -O2 -j $(THREADS) $(VERILATOR_EXTRA) -Wno-fatal -Wno-lint -Wno-style --top-module svr_host_tb

.PHONY: all test lint run mutant-build mutant-test $(RUNS)

all: test

test:
	@passed=0; failed=0; for check in lint $(RUNS); do \
	  if $(MAKE) --no-print-directory $$check; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

lint:
	cd $(ROOT) && for build in 0 1 2; do \
	  verilator --lint-only -Wall -GCfgSel=$$build dv/unit/host/svr_host_lint.vlt $(RTL) \
	    dv/unit/host/svr_host_lint.sv --top-module svr_host_lint || exit 1; \
	done
	cd $(ROOT) && slang -q $(RTL) --top svr_host
	cd $(ROOT) && TMPDIR=/tmp yosys -q -p "read_slang $(RTL) --top svr_host; \
	  hierarchy -top svr_host; proc; check -assert"

$(BUILD)/obj_%/svr_host_tb: $(addprefix $(ROOT)/,$(RTL) $(TB))
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(SIM_FLAGS) -GCfgSel=$* $(RTL) $(TB) -Mdir $(BUILD)/obj_$* \
	  -o svr_host_tb > $(BUILD)/build_$*.log 2>&1 || { tail -20 $(BUILD)/build_$*.log; exit 1; }

run: $(RUNS)

.SECONDEXPANSION:
$(RUNS): b%: $$(BUILD)/obj_$$(word 1,$$(subst -, ,$$*))/svr_host_tb
	@build=$(word 1,$(subst -, ,$*)); test=$(word 2,$(subst -, ,$*)); seed=$(word 3,$(subst -, ,$*)); \
	log=$(BUILD)/run_b$${build}_$${test}_s$$seed.log; \
	if $< +test=$$test +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	  +verilator+coverage+file+$${log%.log}.dat > $$log 2>&1 && grep -q "^PASS" $$log; then \
	  echo "build $$build $$test seed $$seed passed"; \
	else \
	  grep -E "ERROR|FAIL|Assertion|%Error|%Fatal" $$log | head -10; \
	  echo "build $$build $$test seed $$seed FAILED"; exit 1; \
	fi

# MUTANTS
mutant-build: $(BUILD)/obj_1/svr_host_tb

mutant-test: $(filter b1-%,$(RUNS))
