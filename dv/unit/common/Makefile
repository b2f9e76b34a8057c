ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/common
THREADS ?= 8
COVERAGE := --coverage-line --coverage-user
SEEDS ?= 1 2

SOURCES := $(addprefix $(ROOT)/rtl/common/,$(shell cat $(ROOT)/rtl/common/svr_common.f)) \
  $(addprefix $(ROOT)/dv/unit/common/,$(shell cat $(ROOT)/dv/unit/common/svr_common_tb.f)) \
  $(addprefix $(ROOT)/dv/macros/,$(shell cat $(ROOT)/dv/macros/svr_macros.f))
DEFINES.behavioral :=
DEFINES.macros := +define+SVR_SRAM_MACROS -F dv/macros/svr_macros.f
RUNS := $(foreach variant,behavioral macros,$(addprefix $(variant)-,$(SEEDS)))

.PHONY: all test mutant-build mutant-test $(RUNS)

all: test

test:
	@passed=0; failed=0; for check in $(RUNS); do \
	  if $(MAKE) --no-print-directory $$check; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

$(BUILD)/%/Vsvr_common_tb: $(SOURCES)
	@mkdir -p $(@D)
	cd $(ROOT) && verilator --binary -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --timing --assert $(COVERAGE) -j $(THREADS) $(VERILATOR_EXTRA) --top-module svr_common_tb -Mdir $(@D) \
	  -F rtl/common/svr_common.f -F dv/unit/common/svr_common_tb.f $(DEFINES.$*) \
	  > $(@D).log 2>&1 || { tail -20 $(@D).log; exit 1; }

# A run passes only on its PASSED line, so a crash or an empty log fails
.SECONDEXPANSION:
$(RUNS): %: $$(BUILD)/$$(firstword $$(subst -, ,$$*))/Vsvr_common_tb
	@variant=$(firstword $(subst -, ,$*)); seed=$(lastword $(subst -, ,$*)); log=$(BUILD)/$${variant}_seed$$seed.log; \
	if $< +verilator+seed+$$seed +verilator+rand+reset+2 +verilator+coverage+file+$${log%.log}.dat > $$log 2>&1 && grep -q "svr_common_tb PASSED" $$log; then \
	  echo "$$variant seed $$seed passed"; \
	else \
	  grep -E "%Error|%Fatal|Assertion" $$log | head -10; echo "$$variant seed $$seed FAILED"; exit 1; \
	fi

# MUTANTS
# The macro build also keeps the small memories in flops, so it covers both paths.
mutant-build: $(BUILD)/macros/Vsvr_common_tb

mutant-test: macros-1
