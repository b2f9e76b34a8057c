ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/corr
THREADS ?= 1
COVERAGE := --coverage-line --coverage-user
JOBS ?= 2
TESTS := bpsk start commit slew blank tic boc overrun limits miss mixed rearm landing gold goldstart backslew late shortword goldwrap burst flood floodnear
SEEDS := 1 2 3

# KNOWN FAILURES
# run:assertion. The firings of that assertion on that run are a known failure, listed in
# the known issues, and any other failure of the run still fails it.
KNOWN :=

# RUNS
# Every test runs with three seeds on one engine (three channels, one band) and
# on two engines (six channels, two bands). The 16-engine build adds the
# command, update and read routing of every engine, the channel map up to 47
# and misses of several engines in one clock, so it runs only the tests that
# use those, with one seed. Its per-channel behaviour is the same as on two
# engines.
WIDE_TESTS := bpsk tic overrun miss mixed
RUNS := $(foreach engines,1 2,$(foreach test,$(TESTS),$(foreach seed,$(SEEDS),e$(engines)-$(test)-$(seed)))) \
  $(foreach test,$(WIDE_TESTS),e16-$(test)-1)

SOURCES := $(ROOT)/rtl/svr_pkg.sv $(ROOT)/rtl/common/svr_fifo.sv $(addprefix $(ROOT)/rtl/corr/,$(shell cat $(ROOT)/rtl/corr/svr_corr.f)) \
  $(addprefix $(ROOT)/,$(filter %.sv,$(shell cat $(ROOT)/dv/unit/corr/svr_corr_tb.f)))

.PHONY: all test mutant-build mutant-test $(RUNS)

all: test

test:
	@rm -f $(BUILD)/results/*.result
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(RUNS) || true
	@passed=0; failed=0; known=0; for run in $(RUNS); do \
	  if grep -qs '^PASS' $(BUILD)/results/$$run.result; then passed=$$((passed + 1)); \
	  elif grep -qs '^KNOWN' $(BUILD)/results/$$run.result; then known=$$((known + 1)); echo "KNOWN FAIL $$run"; \
	  else failed=$$((failed + 1)); echo "FAIL $$run (see $(BUILD)/results/$$run.log)"; fi; \
	done; echo "corr: $$passed passed, $$known known failures, $$failed failed"; [ $$failed -eq 0 ]

$(BUILD)/e%/svr_corr_tb: $(SOURCES)
	@mkdir -p $(@D)
	cd $(ROOT) && verilator --binary -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --timing --assert $(COVERAGE) -Wno-fatal -Wno-lint -Wno-style -j $(THREADS) $(VERILATOR_EXTRA) \
	  --top-module svr_corr_tb -GEngines=$* -f dv/unit/corr/svr_corr_tb.f -Mdir $(@D) -o svr_corr_tb \
	  > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }

# The overrun and missing-word assertions must fire exactly as often as the
# model predicts, and no other assertion may fire.
.SECONDEXPANSION:
$(RUNS): e%: $$(BUILD)/e$$(word 1,$$(subst -, ,$$*))/svr_corr_tb
	@mkdir -p $(BUILD)/results
	@engines=$(word 1,$(subst -, ,$*)); test=$(word 2,$(subst -, ,$*)); seed=$(word 3,$(subst -, ,$*)); \
	log=$(BUILD)/results/$@.log; verdict=PASS; \
	$< +test=$$test +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 +verilator+error+limit+1000000 \
	  +verilator+coverage+file+$(BUILD)/results/$@.dat > $$log 2>&1 \
	  && grep -q "^RESULT PASS" $$log || verdict=FAIL; \
	for name in a_no_overrun a_window_word_present; do \
	  expected=$$(sed -n "s/^EXPECT $$name \([0-9]*\)$$/\1/p" $$log); \
	  seen=$$(grep -c "Assertion failed in .*\.$$name:" $$log); \
	  if [ -z "$$expected" ] || [ "$$seen" -ne "$$expected" ]; then \
	    verdict=FAIL; echo "  $$name fired $$seen times, expected $${expected:-unknown}" >> $$log; \
	  fi; \
	done; \
	excused="$(patsubst $@:%,%,$(filter $@:%,$(KNOWN)))"; \
	others=$$(grep "Assertion failed" $$log | grep -v "\.a_no_overrun:\|\.a_window_word_present:" \
	  | grep -cv "\.$${excused:-no_assertion_is_excused}:" || true); \
	if [ "$$others" -ne 0 ]; then verdict=FAIL; echo "  $$others other assertion failures" >> $$log; fi; \
	if [ $$verdict = PASS ] && [ -n "$$excused" ] && grep -q "Assertion failed in .*\.$$excused:" $$log; then \
	  verdict=KNOWN; echo "  $$excused fired $$(grep -c "Assertion failed in .*\.$$excused:" $$log) times (known)" >> $$log; fi; \
	[ $$verdict = PASS ] || grep -E "ERROR|FAIL|%Error|%Fatal|fired|other assertion" $$log | head -5; \
	echo "$$verdict engines=$$engines test=$$test seed=$$seed" | tee $(BUILD)/results/$@.result; \
	[ $$verdict != FAIL ]

# MUTANTS
mutant-build: $(BUILD)/e2/svr_corr_tb

mutant-test: $(addsuffix -1,$(addprefix e2-,$(TESTS)))
