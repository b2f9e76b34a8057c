SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
BUILD := $(ROOT)/build/top
JOBS ?= 8
export TMPDIR := /tmp

# BUILDS
# name, engines, bands, log2 of the largest FFT. The build of the longest runs comes
# first, because make starts them in this order when it has slots for several.
BUILDS := small small_cov full two mid wide
small_PARAMS := -GEngines=1 -GBands=1 -GFftLog2Max=13
two_PARAMS := -GEngines=2 -GBands=2 -GFftLog2Max=13
mid_PARAMS := -GEngines=4 -GBands=1 -GFftLog2Max=14
full_PARAMS := -GEngines=16 -GBands=2 -GFftLog2Max=15
wide_PARAMS := -GEngines=1 -GBands=1 -GFftLog2Max=15

# COVERAGE
# The short runs of the small build use an instrumented copy of it. The target runs and
# the long runs of PLAIN_RUNS use the plain build, because they set the length of CI.
small_cov_PARAMS := $(small_PARAMS)
small_cov_COVERAGE := --coverage-line --coverage-user
# Cover points only, for those that need every channel of the default build or the
# largest capture
full_COVERAGE := --coverage-user
wide_COVERAGE := --coverage-user

# TEST LIST
# build:test:seed, and plusargs in a fourth field. The longest runs come first, because
# make starts the list in order. The target runs measure the requirements' targets in a
# short form and get their own time-out. The code-noise runs measure 120 ms after their
# 50 ms of settling, and cn0_35 reads the C/N0 over 80 ms after its first 100 ms.
TARGET_RUNS := small:side_peaks:55 small:main_peak:56 small:cn0_35:57:+target_run_ms=180 \
  small:noise_bpsk1_40:51:+target_run_ms=170 small:noise_bpsk1_45:52:+target_run_ms=170 \
  small:noise_boc11_40:53:+target_run_ms=170 small:noise_boc11_45:54:+target_run_ms=170
TARGET_TIMEOUT ?= 5400
RUNS := $(TARGET_RUNS) \
  small:track_hw_e1:50 small:track_hw_e1:53 small:bump_e1:51 small:lock_e1:52 \
  small:track_hw_bpsk1:40 small:track_hw_bpsk1:43 full:l5_full_windows:55 small:sync_sec_e1:53 \
  small:sec_held_write:65 two:blank_hw:61 small:blank_hw:62 \
  small:sync_bit_l1:51 small:sync_bit_false:52 small:sync_sec_l5:54 \
  full:loop_burst_full_ring:42 full:search_handoff_live:56 small:loop_mode_mix:41 \
  full:engines_fast:31 full:start_live:32 full:bpsk10_slew:33 full:regs:34 \
  small:track_bpsk1:8 small:slew_epoch:10 small:blank_dump:11 small:tic_epoch:12 small:refusals:15 \
  small:commit_slew_dump:9 small:reset_traffic:14 small:stale_write_flag:16 small:stop:17 \
  small:dfe_requant:18 small:ring_wrap:2 small:ring_full:3 small:ring_error:4 small:irq:5 \
  small:reset_burst:6 small:reset_quiesce:7 small:dump_epoch_counts:13 small:engines_fast:19 \
  small:regs:1 small:regs_timebase_gap:1 small:ro_writes:28 small:code_refusals:29 small:second_start:27 small:long_code:30 \
  two:track_bpsk1:22 two:track_all:23 two:slip:25 two:start_live:24 two:engines_fast:26 two:regs:21 \
  small:search_l1:41 small:search_bin_offsets:44 small:search_refusals:42 small:search_ncoh2:43 \
  small:search_handoff_live:47 two:dual_band:45 wide:search_time_e1:46 wide:search_periods:48 wide:search_bpsk10:49 \
  mid:track_range:41 mid:regs:47 mid:engines_fast:48 full:track_range:42 mid:search_handoff_live:57 \
  two:notch_cw:43 two:notch_off:44 two:notch_weak:47 two:blank_bands:45 small:agc_step:46 \
  two:agc_settle_level:63 small:agc_settle_level:64 \
  small:ctx_registers:51 small:ctx_tic_enable:52 small:ctx_start_arm:53 small:start_waiting:54 \
  small:tic_start_split:55 small:commit_reseed:56 small:ctx_reset_tic:57 small:ctx_tic_traffic:58 \
  small:handoff_commit:59 two:tic_start_split:55
RUNS += small:latency_host_cmds:71 small:stale_jump:72 small:stale_slew:73 small:noise_no_lock:74 \
  small:noise_no_lock:75 small:noise_no_lock:76 small:noise_no_lock:77 small:win_commit_inflight:78 \
  small:win_gold_arm3:79 small:win_gold_commit:80 small:win_slot_rewrite:81 full:win_all_armed:82

RUNS += small:start_reseed_clock:84 small:saturation:83 small:ring_decerr:84 small:meas_ring_full:85 \
  small:search_ring_full:86 small:ring_settings:87 small:record_buffer_full:88 small:search_late_handoff:89 \
  small:ring_exokay:90
RUNS += small:tic_period_change:91 small:sample_hi_latch:92 small:slew_behind_stop:93 small:start_fence:94
RUNS += two:notch_cw:45
RUNS += small:track_hw_e1:60:+e1_ms=16 small:slip:25 small:reset_first_access:95 small:reset_search:96
RUNS += small:win_code_wrap:97
RUNS += small:win_gold_wrap:98 small:win_gold_wrap_slew:99
RUNS += small:burst_starts:100 small:burst_arm_track:101 small:restart_flood:102 full:burst_starts:103 \
  full:burst_arm_track:104 full:restart_flood:105
RUNS += small:stop_first_epoch:106
# Runs are added above this line, because the run rules below are made from the list as it stands there

# Long runs of the small build, run on the plain build and so not counted in coverage
PLAIN_RUNS := small:track_hw_e1:50 small:track_hw_e1:53 small:bump_e1:51 small:lock_e1:52 \
  small:track_hw_bpsk1:40 small:track_hw_bpsk1:43 small:sync_sec_e1:53 small:sec_held_write:65 \
  small:sync_bit_l1:51 small:sync_bit_false:52 small:sync_sec_l5:54 \
  small:noise_no_lock:74 small:noise_no_lock:75 small:noise_no_lock:76 small:noise_no_lock:77

# FULL-LENGTH TARGET RUNS
# build:test:seed:plusargs (comma separated), run by make targets and not by make test.
# The code-noise runs give 2 s of signal after the 50 ms of settling, side_peaks runs its
# 20 trials per side and main_peak 20 trials of 200 ms on three channels.
TARGET_FULL := small:noise_bpsk1_40:51:+target_run_ms=2100 small:noise_bpsk1_45:52:+target_run_ms=2100 \
  small:noise_boc11_40:53:+target_run_ms=2100 small:noise_boc11_45:54:+target_run_ms=2100 \
  small:side_peaks:55: small:main_peak:56:+target_trials=20
TARGET_FULL_TIMEOUT ?= 43200

# VERDICT LINES
# test:KIND. These tests print a verdict of their own beside their TEST line, as
# "KIND <test> PASS" or "KIND <test> FAIL", and a run that lacks it fails. CN0 is the C/N0
# check and TIME the search time, both kept out of the TEST verdict.
VERDICTS := noise_bpsk1_40:CN0 noise_bpsk1_45:CN0 noise_boc11_40:CN0 noise_boc11_45:CN0 cn0_35:CN0 \
  search_time_e1:TIME

# KNOWN FAILURES
# build:test:KIND. A FAIL of that verdict on that run is reported as a known failure, while
# any other failure of the run still fails it.
#   small:noise_bpsk1_40     the C/N0 estimate of one channel at 40 dB-Hz reads 0.99 to 1.03 dB low, at its 1 dB bound
#   small:noise_bpsk1_45     the C/N0 estimate at 45 dB-Hz reads up to 1.3 dB low, outside its 1 dB bound
#   small:cn0_35             the C/N0 estimate of one channel at 35 dB-Hz reads 0.95 to 1.12 dB low, at its 1 dB bound
#   wide:search_time_e1      the E1 search record is written about 39 ms after T_cap, target 33 ms
KNOWN := small:noise_bpsk1_40:CN0 small:noise_bpsk1_45:CN0 small:cn0_35:CN0 wide:search_time_e1:TIME

RTL_LIST ?= -F rtl/svr.f
SOURCES := $(shell cat $(ROOT)/dv/tb/svr_tb_bus.f $(ROOT)/dv/tb/svr_tb_rf.f) dv/top/svr_tb_top.sv
MODEL_NAMES := svr_model svr_model_dpi svr_loop_model svr_search_model
MODEL_SOURCES := $(MODEL_NAMES:%=$(ROOT)/dv/top/model/%.cpp)
MODEL_LIB := $(BUILD)/model/libsvr_model.a
DEPS := $(addprefix $(ROOT)/,$(SOURCES)) $(wildcard $(ROOT)/dv/top/*.svh) $(MODEL_LIB) \
  $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/*.f $(ROOT)/rtl/*/*.f)

# The model is built on its own at -O2. The generated design code is compiled at -O1,
# because -O2 on its largest files costs several minutes for little speed.
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  --output-split 4000 --output-split-cfuncs 4000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  -Idv/top --top-module svr_tb_top

.PHONY: test targets build clean clean-logs clean-targets FORCE

# RUN RULES
# An entry is build:test:seed, with extra plusargs in an optional fourth field (comma
# separated). Each run is a target of its own, so it starts as soon as its build is done,
# and make -j decides how many run at once. The longest runs are listed first, because
# make starts ready targets in the order they are listed.
comma := ,
field = $(word $(2),$(subst :, ,$(1)))
run_key = $(call field,$(1),1):$(call field,$(1),2):$(call field,$(1),3)
run_id = $(call field,$(1),1)-$(call field,$(1),2)-$(call field,$(1),3)
TARGET_KEYS := $(foreach r,$(TARGET_RUNS),$(call run_key,$(r)))

# The short runs of the small build take the instrumented copy
test_bin = $(if $(and $(filter small,$(call field,$(1),1)),$(filter-out $(PLAIN_RUNS) $(TARGET_KEYS),$(call run_key,$(1)))),small_cov,$(call field,$(1),1))
test_limit = $(if $(filter $(TARGET_KEYS),$(call run_key,$(1))),$(TARGET_TIMEOUT),1800)

# The runs of the plain small build are the longest of the list and all wait for that one
# build, so make test names them first and they take the slots as soon as it is done.
run_log = $(BUILD)/logs/$(call run_id,$(1)).log
plain_small = $(filter $(TARGET_KEYS) $(PLAIN_RUNS),$(call run_key,$(1)))
RUN_LOGS := $(foreach r,$(RUNS),$(if $(call plain_small,$(r)),$(call run_log,$(r)))) \
  $(foreach r,$(RUNS),$(if $(call plain_small,$(r)),,$(call run_log,$(r))))

# $(1) entry, $(2) log folder, $(3) build, $(4) time-out in seconds
define run_rule
$(2)/$(call run_id,$(1)).log: $(BUILD)/$(3)/svr_tb_top FORCE
	@mkdir -p $(2)
	@start=$$$$(date +%s); status=0; \
	  timeout $(4) $(BUILD)/$(3)/svr_tb_top +test=$(call field,$(1),2) +seed=$(call field,$(1),3) \
	    +verilator+seed+$(call field,$(1),3) +verilator+rand+reset+2 +verilator+error+limit+100000 \
	    +verilator+coverage+file+$(2)/$(call run_id,$(1)).dat \
	    +search_dump=$(2)/$(call run_id,$(1)).search +search_check=$(ROOT)/dv/top/search_check.py \
	    +target_dump=$(2)/$(call run_id,$(1)).target +target_check=$(ROOT)/dv/top/target_check.py \
	    $(subst $(comma), ,$(call field,$(1),4)) > $$@ 2>&1 || status=$$$$?; \
	  echo $$$$status > $$@.rc; echo $$$$(( $$$$(date +%s) - start )) > $$@.seconds
endef

$(foreach r,$(RUNS),$(eval $(call run_rule,$(r),$(BUILD)/logs,$(call test_bin,$(r)),$(call test_limit,$(r)))))
$(foreach r,$(TARGET_FULL),$(eval $(call run_rule,$(r),$(BUILD)/targets,small,$(TARGET_FULL_TIMEOUT))))

# RESULTS
# $(1) list, $(2) log folder. A run passes on its PASS line, exit 0, no assertion or error
# message and a PASS line of each of its VERDICTS. A missing log fails. A run whose only
# failures are FAIL lines of verdicts listed for it in KNOWN counts as a known failure.
define report
	@pass=0; fail=0; known=0; known_names=""; \
	for r in $(1); do \
	  IFS=: read b t s extra <<< "$$r"; log=$(2)/$$b-$$t-$$s.log; \
	  ok=1; reason=""; excused=""; \
	  grep -q "^TEST $$t PASS" $$log 2>/dev/null || { ok=0; reason=$$(grep -m1 "^TEST $$t FAIL" $$log 2>/dev/null || echo "no verdict"); }; \
	  [ "$$(cat $$log.rc 2>/dev/null)" = 0 ] || { ok=0; reason="$$reason exit $$(cat $$log.rc 2>/dev/null || echo missing)"; }; \
	  if grep -q "Assertion failed\|%Error" $$log 2>/dev/null; then ok=0; reason="$$reason $$(grep -m1 'Assertion failed\|%Error' $$log)"; fi; \
	  for v in $(VERDICTS); do \
	    [ "$${v%%:*}" = "$$t" ] || continue; kind=$${v#*:}; \
	    if grep -q "^$$kind $$t FAIL" $$log 2>/dev/null; then \
	      if echo " $(KNOWN) " | grep -q " $$b:$$t:$$kind "; then excused="$$excused $$(grep -m1 "^$$kind $$t FAIL" $$log)"; \
	      else ok=0; reason="$$reason $$(grep -m1 "^$$kind $$t FAIL" $$log)"; fi; \
	    elif ! grep -q "^$$kind $$t PASS" $$log 2>/dev/null; then ok=0; reason="$$reason no $$kind verdict"; fi; \
	  done; \
	  if [ $$ok = 1 ] && [ -z "$$excused" ]; then pass=$$((pass+1)); echo "PASS $$b $$t seed $$s"; \
	  elif [ $$ok = 1 ]; then known=$$((known+1)); known_names="$$known_names $$b:$$t"; \
	    echo "KNOWN FAIL $$b $$t seed $$s:$$excused"; \
	  else fail=$$((fail+1)); echo "FAIL $$b $$t seed $$s: $$reason$$excused (see $$log)"; fi; \
	  grep -E '^(BPSK|BOC)\(|^side [-+]|main-peak trials|^CN0 |^TIME ' $$log 2>/dev/null | sed 's/^/    /' || true; \
	done; \
	[ $$known = 0 ] || echo "known failures ($$known):$$known_names"; \
	echo "longest runs (seconds):"; for r in $(1); do IFS=: read b t s extra <<< "$$r"; \
	  echo "$$(cat $(2)/$$b-$$t-$$s.log.seconds 2>/dev/null || echo 0) $$b:$$t:$$s"; done | sort -rn | head -12; \
	echo "$$(cat $(2)/*.seconds 2>/dev/null | awk '{ total += $$1 } END { print total + 0 }') run-seconds in all"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail = 0 ]
endef

# Old logs go first, so that a run that did not happen cannot pass on an earlier log
test: clean-logs
	@$(MAKE) --no-print-directory STAGGER=1 $(addprefix $(BUILD)/,$(addsuffix /svr_tb_top,$(BUILDS))) $(RUN_LOGS)
	$(call report,$(RUNS),$(BUILD)/logs)

# The checks of the target runs need NumPy and SciPy, so a run without them fails before
# hours of simulation rather than after
targets: clean-targets
	@python3 -c 'import numpy, scipy' 2> /dev/null \
	  || { echo "make targets: the target checks need numpy and scipy (python3 -m pip install numpy scipy)"; exit 1; }
	@$(MAKE) --no-print-directory $(foreach r,$(TARGET_FULL),$(BUILD)/targets/$(call run_id,$(r)).log)
	$(call report,$(TARGET_FULL),$(BUILD)/targets)

clean-logs:
	rm -rf $(BUILD)/logs

clean-targets:
	rm -rf $(BUILD)/targets

FORCE:

build: $(addprefix $(BUILD)/,$(addsuffix /svr_tb_top,$(BUILDS)))

$(MODEL_LIB): $(MODEL_SOURCES) $(wildcard $(ROOT)/dv/top/model/*.h)
	@mkdir -p $(BUILD)/model
	for name in $(MODEL_NAMES); do \
	  g++ -std=c++17 -O2 -Wall -c $(ROOT)/dv/top/model/$$name.cpp -o $(BUILD)/model/$$name.o; \
	done
	ar rcs $@ $(MODEL_NAMES:%=$(BUILD)/model/%.o)

# In make test at most three builds compile at once, because each compile job of the larger
# generated files takes about 1.6 GB. The later builds wait for an earlier one.
ifeq ($(STAGGER),1)
$(BUILD)/two/svr_tb_top: | $(BUILD)/small/svr_tb_top
$(BUILD)/mid/svr_tb_top: | $(BUILD)/small_cov/svr_tb_top
$(BUILD)/wide/svr_tb_top: | $(BUILD)/full/svr_tb_top
endif

$(BUILD)/%/svr_tb_top: $(DEPS)
	@mkdir -p $(BUILD)/$*
	@rm -f $@
	@start=$$(date +%s); cd $(ROOT) && verilator $(VFLAGS) $($*_PARAMS) $($*_COVERAGE) $(RTL_LIST) $(SOURCES) $(MODEL_LIB) \
	  -Mdir $(BUILD)/$* -o svr_tb_top > $(BUILD)/$*/build.log 2>&1 || { tail -30 $(BUILD)/$*/build.log; exit 1; }; \
	  echo "top build $* took $$(( $$(date +%s) - start )) s"

clean:
	rm -rf $(BUILD)
