ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/loop
BIN := $(BUILD)/obj/svr_loop_tb
SEEDS ?= 1 2 3 4 5
THREADS ?= 4
COVERAGE := --coverage-line --coverage-user
BUILDS := SvrCfgDefault SvrCfgSmall SvrCfgLayout
RTL := rtl/svr_pkg.sv rtl/common/svr_fifo.sv \
  rtl/common/svr_ram_pkg.sv rtl/common/svr_ram_fill.sv rtl/common/svr_ram_2p.sv rtl/common/svr_mul.sv \
  $(addprefix rtl/loop/,$(shell cat $(ROOT)/rtl/loop/svr_loop.f))

.PHONY: all test lint elab run mutant-build mutant-test

all: test

test:
	@passed=0; failed=0; for check in lint elab $(addprefix seed-,$(SEEDS)); do \
	  if $(MAKE) --no-print-directory $$check; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# The package's constants that this unit does not use are not reported.
lint:
	@mkdir -p $(BUILD)
	@cd $(ROOT) && for build in $(BUILDS); do \
	  printf 'module lint_%s;\n  svr_loop_lint #(.Cfg(svr_pkg::%s)) u_lint ();\nendmodule\n' $$build $$build \
	    > $(BUILD)/lint_$$build.sv; \
	  verilator --lint-only -Wall -Wno-UNUSEDPARAM $(RTL) dv/unit/loop/svr_loop_lint.sv \
	    $(BUILD)/lint_$$build.sv --top-module lint_$$build || exit 1; \
	  slang -q $(RTL) dv/unit/loop/svr_loop_lint.sv $(BUILD)/lint_$$build.sv --top lint_$$build || exit 1; \
	  echo "lint $$build clean"; \
	done

elab:
	@mkdir -p $(BUILD)
	@cd $(ROOT) && for build in $(BUILDS); do \
	  printf 'read_slang -DSYNTHESIS %s dv/unit/loop/svr_loop_lint.sv %s --top lint_%s\nhierarchy -top lint_%s\nproc\nflatten\ncheck -assert\n' \
	    "$(RTL)" $(BUILD)/lint_$$build.sv $$build $$build > $(BUILD)/elab_$$build.ys; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab_$$build.log $(BUILD)/elab_$$build.ys > /dev/null || \
	    { tail -20 $(BUILD)/elab_$$build.log; exit 1; }; \
	  echo "elab $$build clean"; \
	done

$(BIN): $(addprefix $(ROOT)/,$(RTL)) $(wildcard $(ROOT)/dv/unit/loop/*.sv) $(ROOT)/dv/unit/loop/svr_loop_tb.f
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator --binary -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --timing --assert $(COVERAGE) -j $(THREADS) $(VERILATOR_EXTRA) -Wno-fatal -Wno-lint -Wno-style \
	  -f dv/unit/loop/svr_loop_tb.f --top-module svr_loop_tb -Mdir $(BUILD)/obj -o svr_loop_tb \
	  > $(BUILD)/build.log 2>&1 || { tail -20 $(BUILD)/build.log; exit 1; }

run: $(addprefix seed-,$(SEEDS))

seed-%: $(BIN)
	@log=$(BUILD)/seed$*.log; \
	if $(BIN) +seed=$* +verilator+seed+$* +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(BUILD)/seed$*.dat > $$log 2>&1 && grep -q "self-test PASSED" $$log; then \
	  echo "seed $* passed: $$(grep 'worst lone' $$log)"; \
	else \
	  tail -5 $$log; echo "seed $* FAILED"; exit 1; \
	fi

# MUTANTS
mutant-build: $(BIN)

mutant-test: run
