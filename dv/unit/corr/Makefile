ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/corr
THREADS ?= 0
ENGINES ?= 1 2 16
TESTS := bpsk start commit slew blank tic boc overrun limits miss mixed

SOURCES := $(ROOT)/rtl/svr_pkg.sv $(addprefix $(ROOT)/rtl/corr/,$(shell cat $(ROOT)/rtl/corr/svr_corr.f)) \
  $(addprefix $(ROOT)/,$(filter %.sv,$(shell cat $(ROOT)/dv/unit/corr/svr_corr_tb.f)))
RUNS := $(foreach engines,$(ENGINES),$(addprefix e$(engines)-,$(TESTS)))

.PHONY: all test mutant-build mutant-test $(RUNS)

all: test

test:
	@passed=0; failed=0; for check in $(RUNS); do \
	  if $(MAKE) --no-print-directory $$check; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

$(BUILD)/e%/svr_corr_tb: $(SOURCES)
	@mkdir -p $(@D)
	cd $(ROOT) && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(THREADS) \
	  --top-module svr_corr_tb -GEngines=$* -f dv/unit/corr/svr_corr_tb.f -Mdir $(@D) -o svr_corr_tb \
	  > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }

# The overrun and missing-word assertions must fire exactly as often as the
# model predicts, and no other assertion may fire.
.SECONDEXPANSION:
$(RUNS): e%: $$(BUILD)/e$$(firstword $$(subst -, ,$$*))/svr_corr_tb
	@engines=$(firstword $(subst -, ,$*)); test=$(lastword $(subst -, ,$*)); log=$(BUILD)/e$$engines/$$test.log; \
	verdict=PASS; \
	$< +test=$$test +seed=1 +verilator+error+limit+1000000 > $$log 2>&1 && grep -q "^RESULT PASS" $$log || verdict=FAIL; \
	for name in a_no_overrun a_window_word_present; do \
	  expected=$$(sed -n "s/^EXPECT $$name \([0-9]*\)$$/\1/p" $$log); \
	  seen=$$(grep -c "Assertion failed in .*\.$$name:" $$log); \
	  if [ -z "$$expected" ] || [ "$$seen" -ne "$$expected" ]; then \
	    verdict=FAIL; echo "  $$name fired $$seen times, expected $${expected:-unknown}"; \
	  fi; \
	done; \
	others=$$(grep "Assertion failed" $$log | grep -cv "\.a_no_overrun:\|\.a_window_word_present:"); \
	if [ "$$others" -ne 0 ]; then verdict=FAIL; echo "  $$others other assertion failures"; fi; \
	[ $$verdict = PASS ] || grep -E "ERROR|FAIL|%Error|%Fatal" $$log | head -5; \
	echo "$$verdict engines=$$engines test=$$test"; [ $$verdict = PASS ]

# MUTANTS
mutant-build: $(BUILD)/e2/svr_corr_tb

mutant-test: $(addprefix e2-,$(TESTS))
