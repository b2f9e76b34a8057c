ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/rsmp
export PYTHONDONTWRITEBYTECODE := 1
SEED ?= 1
THREADS ?= 4
COVERAGE := --coverage-line --coverage-user

RTL := rtl/svr_pkg.sv rtl/common/svr_fifo.sv \
  rtl/common/svr_ram_pkg.sv rtl/common/svr_ram_fill.sv rtl/common/svr_ram_1p.sv \
  $(addprefix rtl/rsmp/,$(shell cat $(ROOT)/rtl/rsmp/svr_rsmp.f))
TB := dv/unit/rsmp/svr_rsmp_tb.sv
SMALL := dv/unit/rsmp/svr_rsmp_small.sv
CHECK := python3 dv/unit/rsmp/rsmp_check.py
DEPS := $(addprefix $(ROOT)/,$(RTL) $(TB) rtl/rsmp/svr_rsmp.f)

# scenario:bands:log2 N_max
RUNS ?= main:2:13 small:1:13 full:2:15

.PHONY: all test lint taps run mutant-build mutant-test

all: test

test:
	@passed=0; failed=0; for check in taps lint $(foreach run,$(RUNS),run-$(word 1,$(subst :, ,$(run)))); do \
	  if $(MAKE) --no-print-directory $$check; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# The tap module and the table of the unit notes must match their generator
taps:
	cd $(ROOT) && python3 scripts/gen_rsmp_taps.py --check

# The default build and, through a wrapper, the small build are linted
lint:
	@mkdir -p $(BUILD)
	cd $(ROOT) && verilator --lint-only -Wall $(RTL) --top-module svr_rsmp \
	  > $(BUILD)/lint_verilator.log 2>&1 || { cat $(BUILD)/lint_verilator.log; exit 1; }
	cd $(ROOT) && verilator --lint-only -Wall $(RTL) $(SMALL) \
	  --top-module svr_rsmp_small > $(BUILD)/lint_verilator_small.log 2>&1 \
	  || { cat $(BUILD)/lint_verilator_small.log; exit 1; }
	@cd $(ROOT) && for top in svr_rsmp svr_rsmp_small; do \
	  slang --quiet $(RTL) $(SMALL) --top $$top > $(BUILD)/lint_slang_$$top.log 2>&1 \
	    || { cat $(BUILD)/lint_slang_$$top.log; exit 1; }; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/lint_yosys_$$top.log \
	    -p "read_slang $(RTL) $(SMALL) --top $$top; hierarchy -check -top $$top; proc; check -assert" \
	    > /dev/null || { tail -20 $(BUILD)/lint_yosys_$$top.log; exit 1; }; \
	done
	@echo "lint passed: verilator, slang and yosys on the default and small builds"

$(BUILD)/obj_%/svr_rsmp_tb: $(DEPS)
	@mkdir -p $(@D)
	cd $(ROOT) && verilator --binary -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --timing --assert $(COVERAGE) -O2 -j $(THREADS) $(VERILATOR_EXTRA) \
	  -GBands=$(word 1,$(subst _, ,$*)) -GLog2Max=$(word 2,$(subst _, ,$*)) \
	  $(RTL) $(TB) --top-module svr_rsmp_tb -Mdir $(@D) -o svr_rsmp_tb \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

# A run passes only on the checker's PASS line, so a crash, a missing log
# or an unparsed result fails
define run_one
run-$(1): $(BUILD)/obj_$(2)_$(3)/svr_rsmp_tb
	@mkdir -p $(BUILD)/$(1)_seed$(SEED)
	cd $(ROOT) && $(CHECK) gen $(BUILD)/$(1)_seed$(SEED) --scenario $(1) --bands $(2) --log2max $(3) \
	  --seed $(SEED)
	cd $(ROOT) && $(BUILD)/obj_$(2)_$(3)/svr_rsmp_tb +input=$(BUILD)/$(1)_seed$(SEED)/input.txt \
	  +commands=$(BUILD)/$(1)_seed$(SEED)/commands.txt +log=$(BUILD)/$(1)_seed$(SEED)/sim.txt \
	  +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(BUILD)/$(1)_seed$(SEED)/coverage.dat \
	  > $(BUILD)/$(1)_seed$(SEED)/sim.log 2>&1 \
	  || { tail -20 $(BUILD)/$(1)_seed$(SEED)/sim.log; exit 1; }
	cd $(ROOT) && $(CHECK) check $(BUILD)/$(1)_seed$(SEED) > $(BUILD)/$(1)_seed$(SEED)/check.log; \
	  status=$$$$?; cat $(BUILD)/$(1)_seed$(SEED)/check.log; \
	  grep -q "^PASS " $(BUILD)/$(1)_seed$(SEED)/check.log && exit $$$$status || exit 1
endef

$(foreach run,$(RUNS),$(eval $(call run_one,$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run))),$(word 3,$(subst :, ,$(run))))))

run: $(foreach run,$(RUNS),run-$(word 1,$(subst :, ,$(run))))

# MUTANTS
mutant-build: $(BUILD)/obj_2_13/svr_rsmp_tb

mutant-test: run-main
