ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/bus
BIN := $(BUILD)/obj/svr_bus_tb
SEEDS ?= 1 2 3 4 5
THREADS ?= 4

SOURCES := dv/unit/bus/svr_bus_regfile.sv dv/unit/bus/svr_bus_tb.sv
MODELS := $(shell cat $(ROOT)/dv/tb/svr_tb_bus.f)
FLAGS := --timing -Wall -f dv/tb/svr_tb_bus.f $(SOURCES) --top-module svr_bus_tb

# Each planted fault must stop the run with this message
FAULTS := wlast strb cross4k fixed size aw_unstable b_extra r_unstable \
          sb_dup sb_uncounted sb_content sb_failed
expect.wlast := wlast 1 on beat
expect.strb := partial beats are not allowed
expect.cross4k := crosses 4 KB
expect.fixed := only INCR is allowed
expect.size := only 8-byte beats are allowed
expect.aw_unstable := AW dropped or changed
expect.b_extra := B response without a complete write request
expect.r_unstable := R response dropped or changed
expect.sb_dup := ring scoreboard: ring
expect.sb_uncounted := ring scoreboard: ring
expect.sb_content := ring scoreboard: ring
expect.sb_failed := ring scoreboard: ring

.PHONY: all test lint run faults mutant-build mutant-test

all: test

test:
	@passed=0; failed=0; for check in lint $(addprefix seed-,$(SEEDS)) $(addprefix fault-,$(FAULTS)); do \
	  if $(MAKE) --no-print-directory $$check; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

lint:
	cd $(ROOT) && verilator --lint-only $(FLAGS)

$(BIN): $(addprefix $(ROOT)/,$(MODELS) $(SOURCES) dv/tb/svr_tb_bus.f)
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator --binary -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --assert -j $(THREADS) $(VERILATOR_EXTRA) $(FLAGS) -Mdir $(BUILD)/obj -o svr_bus_tb \
	  > $(BUILD)/build.log 2>&1 || { tail -20 $(BUILD)/build.log; exit 1; }

run: $(addprefix seed-,$(SEEDS))

seed-%: $(BIN)
	@log=$(BUILD)/seed$*.log; \
	if $(BIN) +seed=$* +verilator+seed+$* +verilator+rand+reset+2 > $$log 2>&1 && grep -q "self-test PASSED" $$log; then \
	  echo "seed $* passed"; \
	else \
	  tail -5 $$log; echo "seed $* FAILED"; exit 1; \
	fi

faults: $(addprefix fault-,$(FAULTS))

fault-%: $(BIN)
	@log=$(BUILD)/fault_$*.log; \
	if $(BIN) +seed=1 +fault=$* > $$log 2>&1; then echo "fault $* was not caught"; exit 1; fi; \
	if grep -q "$(expect.$*)" $$log; then echo "fault $* caught"; \
	else tail -5 $$log; echo "fault $* stopped the run without the expected message"; exit 1; fi

# MUTANTS
mutant-build: $(BIN)

mutant-test: seed-1
