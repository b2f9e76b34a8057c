ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/lock
SEEDS ?= 1 2 3
ENGINES ?= 3 16
# The 48-channel build runs shorter streams
SCALE.3 := 2
SCALE.16 := 1

RTL := rtl/svr_pkg.sv rtl/common/svr_fifo.sv rtl/common/svr_rr_arb.sv rtl/common/svr_ram_2p.sv \
       $(addprefix rtl/lock/,$(shell cat $(ROOT)/rtl/lock/svr_lock.f))
SOURCES := $(RTL) dv/unit/lock/svr_lock_ref_pkg.sv dv/unit/lock/svr_lock_tb.sv

# The shared package holds parameters of every unit, so UNUSEDPARAM is
# waived for it as a whole.
LINT_FLAGS := --lint-only -Wall -Wno-UNUSEDPARAM
SIM_FLAGS := --binary --timing --assert -O2 -j 4 -Wno-fatal --top-module svr_lock_tb

.PHONY: all lint run

all: lint run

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

run: $(foreach engines,$(ENGINES),$(BUILD)/obj_$(engines)/svr_lock_tb)
	@for engines in $(ENGINES); do \
	  for seed in $(SEEDS); do \
	    log=$(BUILD)/run_e$${engines}_s$$seed.log; \
	    scale=$$( [ $$engines = 3 ] && echo $(SCALE.3) || echo $(SCALE.16) ); \
	    if $(BUILD)/obj_$$engines/svr_lock_tb +seed=$$seed +scale=$$scale > $$log 2>&1 && \
	       grep -q "self-test PASSED" $$log; then \
	      echo "engines $$engines seed $$seed passed"; \
	    else \
	      grep -E "ERROR|FAIL|Assertion|%Error" $$log | head -10; \
	      echo "engines $$engines seed $$seed FAILED"; exit 1; \
	    fi; \
	  done; \
	done
