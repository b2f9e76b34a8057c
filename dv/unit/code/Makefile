ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/code
MACROS ?= 0
THREADS ?= 2
COVERAGE := --coverage-line --coverage-user

RTL := rtl/svr_pkg.sv $(addprefix rtl/common/,$(shell cat $(ROOT)/rtl/common/svr_common.f)) \
  $(addprefix rtl/code/,$(shell cat $(ROOT)/rtl/code/svr_code.f))
TB := $(addprefix dv/unit/code/,$(shell cat $(ROOT)/dv/unit/code/svr_code_tb.f))

ifeq ($(MACROS),1)
  VARIANT := macros
  DEFINES := +define+SVR_SRAM_MACROS dv/macros/svr_sram_1p_model.sv dv/macros/svr_sram_1p_macros.sv \
    dv/macros/svr_sram_2p_model.sv dv/macros/svr_sram_2p_macros.sv
else
  VARIANT := flops
  DEFINES :=
endif

# Each run is engines, samples, seed and options. Only the runs whose point
# is the load of all 48 channels use the 16-engine build.
RUNS := e4_mixed e1_mixed e4_memory e4_lfsr e16_long e1_w2_credit e1_w3_gold_arm e1_w4_staging \
  e2_w5_stale_gold e1_w6_rearm_commit e1_w7_lookup_commit e1_w8_start_commit e16_arm_all
e4_mixed_ARGS := 4 200000 1
e1_mixed_ARGS := 1 100000 5
e4_memory_ARGS := 4 100000 3 +all_fast +pool=memory
e4_lfsr_ARGS := 4 100000 4 +all_fast +pool=lfsr
e16_long_ARGS := 16 40000 6 +all_fast +pool=long
e1_w2_credit_ARGS := 1 20000 7 +case=w2_credit
e1_w3_gold_arm_ARGS := 1 40000 8 +case=w3_gold_arm
e1_w4_staging_ARGS := 1 30000 9 +case=w4_staging
e2_w5_stale_gold_ARGS := 2 40000 10 +case=w5_stale_gold
e1_w6_rearm_commit_ARGS := 1 40000 12 +case=w6_rearm_commit
e1_w7_lookup_commit_ARGS := 1 50000 13 +case=w7_lookup_commit
e1_w8_start_commit_ARGS := 1 50000 14 +case=w8_start_commit
e16_arm_all_ARGS := 16 40000 11 +case=arm_all +all_fast +pool=short

.PHONY: all lint test mutant-build mutant-test $(RUNS)

all: test

test:
	@passed=0; failed=0; for check in lint $(RUNS); do \
	  if $(MAKE) --no-print-directory $$check; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# Only the package's constants that this unit does not use are waived
lint:
	@mkdir -p $(BUILD)
	cd $(ROOT) && verilator --lint-only -Wall -Wno-UNUSEDPARAM $(RTL) --top-module svr_code \
	  > $(BUILD)/lint_verilator.log 2>&1 || { cat $(BUILD)/lint_verilator.log; exit 1; }
	cd $(ROOT) && slang --quiet $(RTL) --top svr_code > $(BUILD)/lint_slang.log 2>&1 \
	  || { cat $(BUILD)/lint_slang.log; exit 1; }
	cd $(ROOT) && TMPDIR=/tmp yosys -q -l $(BUILD)/lint_yosys.log \
	  -p "read_slang -D SYNTHESIS $(RTL) --top svr_code; hierarchy -check -top svr_code; proc; check -assert" \
	  > /dev/null || { tail -20 $(BUILD)/lint_yosys.log; exit 1; }
	@echo "lint passed: verilator, slang, yosys"

$(BUILD)/obj_$(VARIANT)_%/svr_code_tb: $(addprefix $(ROOT)/,$(RTL) $(TB))
	@mkdir -p $(dir $@)
	cd $(ROOT) && verilator --binary -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --timing --assert $(COVERAGE) -O2 -j $(THREADS) $(VERILATOR_EXTRA) -GEngines=$* $(DEFINES) $(RTL) $(TB) \
	  --top-module svr_code_tb -Mdir $(dir $@) -o svr_code_tb > $(dir $@)build.log 2>&1 \
	  || { tail -20 $(dir $@)build.log; exit 1; }

define run_rule
$(1): $(BUILD)/obj_$(VARIANT)_$(word 1,$($(1)_ARGS))/svr_code_tb
	cd $(ROOT) && $$< +samples=$(word 2,$($(1)_ARGS)) +seed=$(word 3,$($(1)_ARGS)) \
	  +verilator+seed+$(word 3,$($(1)_ARGS)) +verilator+rand+reset+2 \
	  $(wordlist 4,9,$($(1)_ARGS)) +verilator+coverage+file+$(BUILD)/$(1)_$(VARIANT).dat \
	  > $(BUILD)/$(1)_$(VARIANT).log 2>&1 \
	  || { tail -20 $(BUILD)/$(1)_$(VARIANT).log; exit 1; }
	@grep "svr_code_tb" $(BUILD)/$(1)_$(VARIANT).log && grep -q "svr_code_tb PASSED" $(BUILD)/$(1)_$(VARIANT).log
endef

$(foreach run,$(RUNS),$(eval $(call run_rule,$(run))))

# MUTANTS
mutant-build: $(BUILD)/obj_$(VARIANT)_4/svr_code_tb

mutant-test: e4_mixed
