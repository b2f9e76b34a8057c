ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../../..)
BUILD := $(ROOT)/build/fft
export PYTHONDONTWRITEBYTECODE := 1
LOG2MAX ?= 15
SET ?= default
SEED ?= 1
MACROS ?= 0
THREADS ?= 4
COVERAGE := --coverage-line --coverage-user

RTL := rtl/svr_pkg.sv rtl/common/svr_mul.sv \
  rtl/common/svr_ram_pkg.sv rtl/common/svr_ram_fill.sv rtl/common/svr_ram_1p.sv \
  $(addprefix rtl/fft/,$(shell cat $(ROOT)/rtl/fft/svr_fft.f))
TB := dv/unit/fft/svr_fft_tb.sv
CHECK := python3 dv/unit/fft/check_fft.py

ifeq ($(MACROS),1)
  VARIANT := macros$(LOG2MAX)
  DEFINES := +define+SVR_SRAM_MACROS dv/macros/svr_sram_1p_model.sv dv/macros/svr_sram_1p_macros.sv
else
  VARIANT := flops$(LOG2MAX)
  DEFINES :=
endif

OBJ := $(BUILD)/obj_$(VARIANT)
BIN := $(OBJ)/svr_fft_tb
RUN := $(BUILD)/$(SET)_$(VARIANT)_seed$(SEED)

.PHONY: all test lint run frames twiddle mutant-build mutant-test

all: test

test:
	@passed=0; failed=0; for check in twiddle lint run; do \
	  if $(MAKE) --no-print-directory $$check; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# The generated table must match its generator
twiddle:
	cd $(ROOT) && python3 scripts/gen_fft_twiddle.py --check

# Every supported maximum size is linted, with only the package's unused constants waived
lint:
	@mkdir -p $(BUILD)
	@cd $(ROOT) && for size in 13 14 15; do \
	  verilator --lint-only -Wall -Wno-UNUSEDPARAM -GLog2Max=$$size $(RTL) $(TB) \
	    --top-module svr_fft_tb > $(BUILD)/lint_verilator_$$size.log 2>&1 \
	    || { cat $(BUILD)/lint_verilator_$$size.log; exit 1; }; \
	done
	cd $(ROOT) && slang --quiet $(RTL) --top svr_fft > $(BUILD)/lint_slang.log 2>&1 \
	  || { cat $(BUILD)/lint_slang.log; exit 1; }
	cd $(ROOT) && TMPDIR=/tmp yosys -q -l $(BUILD)/lint_yosys.log \
	  -p "read_slang $(RTL) --top svr_fft; hierarchy -check -top svr_fft; proc; check -assert" \
	  > /dev/null || { tail -20 $(BUILD)/lint_yosys.log; exit 1; }
	@echo "lint passed: verilator (13, 14, 15), slang, yosys"

$(BIN): $(addprefix $(ROOT)/,$(RTL) $(TB) rtl/fft/svr_fft.f)
	@mkdir -p $(OBJ)
	cd $(ROOT) && verilator --binary -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" --timing --assert $(COVERAGE) -O2 -j $(THREADS) $(VERILATOR_EXTRA) -GLog2Max=$(LOG2MAX) \
	  $(DEFINES) $(RTL) $(TB) --top-module svr_fft_tb -Mdir $(OBJ) -o svr_fft_tb \
	  > $(OBJ)/build.log 2>&1 || { tail -20 $(OBJ)/build.log; exit 1; }

frames:
	cd $(ROOT) && $(CHECK) gen $(RUN) --set $(SET) --log2-max $(LOG2MAX) --seed $(SEED)

run: $(BIN) frames
	cd $(ROOT) && $(BIN) +frames=$(RUN)/frames.txt +out=$(RUN)/out.txt +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(RUN)/coverage.dat \
	  > $(RUN)/sim.log 2>&1 || { tail -20 $(RUN)/sim.log; exit 1; }
	cd $(ROOT) && $(CHECK) check $(RUN) > $(RUN)/check.log; status=$$?; cat $(RUN)/check.log; exit $$status

# MUTANTS
mutant-build: $(BIN)

mutant-test: run
