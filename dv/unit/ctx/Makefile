ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/ctx
THREADS ?= 4
COVERAGE := --coverage-line --coverage-user

RTL := rtl/svr_pkg.sv $(addprefix rtl/common/,$(shell cat $(ROOT)/rtl/common/svr_common.f)) \
  $(addprefix rtl/ctx/,$(shell cat $(ROOT)/rtl/ctx/svr_ctx.f))
TB := $(addprefix dv/unit/ctx/,$(shell cat $(ROOT)/dv/unit/ctx/svr_ctx_tb.f))

# Each run is engines, seed and engine event latency in clocks
RUNS := e16_s1 e16_s2 e16_s3 e16_s4 e1_s5 e1_s6 e2_s7 e2_s8
e16_s1_ARGS := 16 1 5
e16_s2_ARGS := 16 2 1
e16_s3_ARGS := 16 3 8
e16_s4_ARGS := 16 4 3
e1_s5_ARGS := 1 5 5
e1_s6_ARGS := 1 6 2
e2_s7_ARGS := 2 7 7
e2_s8_ARGS := 2 8 4

.PHONY: all lint test mutant-build mutant-test $(RUNS)

all: test

# The checks run in parallel when make has job slots to give, because the
# instrumented runs of 16 engines are the longest unit runs of CI.
CHECKS := lint $(RUNS)

test:
	@mkdir -p $(BUILD)
	@rm -f $(CHECKS:%=$(BUILD)/%.pass)
	@$(MAKE) --no-print-directory -k $(CHECKS) || true
	@passed=$$(ls $(CHECKS:%=$(BUILD)/%.pass) 2> /dev/null | wc -l); \
	echo "$$passed passed, $$(( $(words $(CHECKS)) - passed )) failed"; [ $$passed -eq $(words $(CHECKS)) ]

# Only the package's constants that this unit does not use are waived
lint:
	@mkdir -p $(BUILD)
	cd $(ROOT) && verilator --lint-only -Wall -Wno-UNUSEDPARAM $(RTL) --top-module svr_ctx \
	  > $(BUILD)/lint_verilator.log 2>&1 || { cat $(BUILD)/lint_verilator.log; exit 1; }
	cd $(ROOT) && slang --quiet $(RTL) --top svr_ctx > $(BUILD)/lint_slang.log 2>&1 \
	  || { cat $(BUILD)/lint_slang.log; exit 1; }
	cd $(ROOT) && TMPDIR=/tmp yosys -q -l $(BUILD)/lint_yosys.log \
	  -p "read_slang -D SYNTHESIS $(RTL) --top svr_ctx; hierarchy -check -top svr_ctx; proc; flatten; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch" \
	  > /dev/null || { tail -20 $(BUILD)/lint_yosys.log; exit 1; }
	@echo "lint passed: verilator, slang, yosys"
	@touch $(BUILD)/lint.pass

# The generated code is split into small files, because as one file the 16-engine
# build compiles on a single core.
$(BUILD)/obj_%/svr_ctx_tb: $(addprefix $(ROOT)/,$(RTL) $(TB))
	@mkdir -p $(dir $@)
	cd $(ROOT) && verilator --binary -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --timing --assert $(COVERAGE) -O2 -j $(THREADS) $(VERILATOR_EXTRA) -Wno-fatal -Wno-lint -Wno-style \
	  --output-split 4000 --output-split-cfuncs 4000 \
	  -GEngines=$* $(RTL) $(TB) --top-module svr_ctx_tb -Mdir $(dir $@) -o svr_ctx_tb \
	  > $(dir $@)build.log 2>&1 || { tail -20 $(dir $@)build.log; exit 1; }

define run_rule
$(1): $(BUILD)/obj_$(word 1,$($(1)_ARGS))/svr_ctx_tb
	cd $(ROOT) && $$< +seed=$(word 2,$($(1)_ARGS)) +event_latency=$(word 3,$($(1)_ARGS)) \
	  +verilator+seed+$(word 2,$($(1)_ARGS)) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(BUILD)/$(1).dat \
	  > $(BUILD)/$(1).log 2>&1 || { tail -20 $(BUILD)/$(1).log; exit 1; }
	@grep "svr_ctx_tb:" $(BUILD)/$(1).log | head -1; grep -q "^PASS" $(BUILD)/$(1).log
	@touch $(BUILD)/$(1).pass
endef

$(foreach run,$(RUNS),$(eval $(call run_rule,$(run))))

# MUTANTS
mutant-build: $(BUILD)/obj_16/svr_ctx_tb

mutant-test: e16_s1 e16_s2 e16_s3 e16_s4
