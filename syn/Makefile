SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
export TMPDIR := /tmp

ROOT := $(abspath ..)
SYN := $(abspath .)
BUILD := $(ROOT)/build/syn
UNITS := dfe code corr ctx loop lock rsmp fft acq host
FULL ?= 0
PERIOD_PS := 10182
JOBS ?= $(shell nproc)
ABC_SCRIPT ?= $(FLOW_HOME)/scripts/abc_speed.script

TOPS := $(addprefix svr_,$(UNITS))
# The correlator's engine is also timed on its own, for its figures by part
ifneq ($(filter corr,$(UNITS)),)
TOPS += svr_corr_engine
endif
ifeq ($(FULL),1)
TOPS += svr_top
endif
# The whole block is the glue of svr_top linked with the unit netlists
TOP_NETLISTS := $(BUILD)/svr_top/glue.v $(foreach unit,$(UNITS),$(BUILD)/svr_$(unit)/netlist.v)

RTL := $(shell find $(ROOT)/rtl -name '*.sv' -o -name '*.f')
SCRIPTS := synth.tcl synth_common.tcl

.PHONY: synth gate-netlist pnr pnr-summary check-env
.DELETE_ON_ERROR:
.SECONDARY:

synth: check-env
	@rm -f $(BUILD)/slack.txt
	@$(MAKE) --no-print-directory -k -j$(JOBS) \
	  $(foreach top,$(TOPS),$(BUILD)/$(top)/summary.tsv $(BUILD)/$(top)/repaired.tsv) || true
	@printf '%-10s %10s %10s %8s %10s %9s %12s %8s %7s %12s %6s %6s  %s\n' unit wns reg2reg failing repaired \
	  cells "area (um2)" flops macros "macro (um2)" "buf %" "inv %" "worst register path (plain)" \
	  | tee $(BUILD)/slack.txt
	@for top in $(TOPS); do \
	  if [ ! -s $(BUILD)/$$top/summary.tsv ]; then \
	    printf '%-10s %10s\n' $${top#svr_} failed; continue; \
	  fi; \
	  repaired=$$(cut -f2 $(BUILD)/$$top/repaired.tsv 2> /dev/null || echo failed); \
	  cells=$$(python3 $(SYN)/area.py --usage $(BUILD)/$$top/usage.json 2> /dev/null) || cells="failed"; \
	  awk -F'\t' -v cells="$$cells" -v repaired="$$repaired" \
	    'BEGIN {n = split(cells, a, "\t"); if (n != 7) for (i = 1; i <= 7; i++) a[i] = "failed"} \
	    {printf "%-10s %10s %10s %8s %10s %9s %12s %8s %7s %12s %6s %6s  %s -> %s\n", $$1, $$2, $$3, $$4, \
	      repaired, a[1], a[2], a[3], a[4], a[5], a[6], a[7], $$5, $$6}' $(BUILD)/$$top/summary.tsv; \
	done | tee -a $(BUILD)/slack.txt
	@awk 'NR > 1 && ($$2 !~ /^-?[0-9.]+$$/ || $$2 + 0 < 0) {bad = 1} END {exit bad}' $(BUILD)/slack.txt \
	  || { echo "synth: setup slack is negative at 98.208 MHz (slow corner)"; exit 1; }
	@awk 'NR > 1 && $$6 !~ /^[0-9]+$$/ {bad = 1} END {exit bad}' $(BUILD)/slack.txt \
	  || { echo "synth: a unit has no cell figures after repair_design"; exit 1; }

check-env:
	@test -n "$${PDK_ROOT:-}" -a -d "$${PDK_ROOT:-}/ihp-sg13g2" || { echo "synth: PDK_ROOT does not hold ihp-sg13g2"; exit 1; }
	@test -f "$(ABC_SCRIPT)" || { echo "synth: ABC script $(ABC_SCRIPT) not found (set FLOW_HOME)"; exit 1; }
	@command -v yosys > /dev/null || { echo "synth: yosys not found"; exit 1; }
	@command -v sta > /dev/null || { echo "synth: sta not found"; exit 1; }

# SYNTHESIS
$(BUILD)/%/netlist.v: $(RTL) $(SCRIPTS)
	@mkdir -p $(@D)
	@cd $(ROOT) && SYNTH_TOP=$* SYNTH_OUT=$@ SYNTH_DIR=$(@D) SYNTH_PERIOD_PS=$(PERIOD_PS) \
	  SYNTH_RTL_F=$(ROOT)/rtl/svr.f SYNTH_ABC_SCRIPT=$(ABC_SCRIPT) $(SYNTH_ENV) \
	  timeout 4h yosys -q -l $(@D)/yosys.log -c $(SYN)/synth.tcl > /dev/null \
	  || { echo "synth $*: yosys failed, see $(@D)/yosys.log"; tail -20 $(@D)/yosys.log; exit 1; }
	@echo "synth $*: netlist written"

# CORRELATOR
# The engine is synthesized once, with its parts kept as modules, and the
# routing around its sixteen instances on its own. The unit's netlist holds
# both and keeps the engine's hierarchy.
ENGINE_PARTS := u_nco u_wipe u_arms u_window u_accum

$(BUILD)/svr_corr_engine/netlist.v: SYNTH_ENV = SYNTH_HIER=1
$(BUILD)/svr_corr_engine/repaired.tsv: STA_PARTS = $(ENGINE_PARTS)

$(BUILD)/svr_corr/routing.v: $(RTL) $(SCRIPTS)
	@mkdir -p $(@D)
	@cd $(ROOT) && SYNTH_TOP=svr_corr SYNTH_BOXES=svr_corr_engine SYNTH_OUT=$@ SYNTH_DIR=$(@D) \
	  SYNTH_PERIOD_PS=$(PERIOD_PS) SYNTH_RTL_F=$(ROOT)/rtl/svr.f SYNTH_ABC_SCRIPT=$(ABC_SCRIPT) \
	  timeout 1h yosys -q -l $(@D)/yosys.log -c $(SYN)/synth.tcl > /dev/null \
	  || { echo "synth svr_corr: yosys failed, see $(@D)/yosys.log"; tail -20 $(@D)/yosys.log; exit 1; }

$(BUILD)/svr_corr/netlist.v: $(BUILD)/svr_corr_engine/netlist.v $(BUILD)/svr_corr/routing.v
	@cat $^ > $@
	@echo "synth svr_corr: netlist written"

# GATE-LEVEL NETLIST
# The small build with svr_top and each unit kept as a module of its own, so that
# the top-level testbench finds the handshakes between the units
GATE := $(BUILD)/svr_top_build

gate-netlist: check-env $(GATE)/netlist.v
	@printf '%9s %12s %8s %7s %12s\n' cells "area (um2)" flops macros "macro (um2)"
	@python3 $(SYN)/area.py $(GATE) | awk -F'\t' '{printf "%9s %12s %8s %7s %12s\n", $$1, $$2, $$3, $$4, $$5}'

$(GATE)/netlist.v: $(RTL) synth_gate.tcl synth_common.tcl svr_top_build.sv
	@mkdir -p $(@D)
	@cd $(ROOT) && SYNTH_OUT=$@ SYNTH_DIR=$(@D) SYNTH_PERIOD_PS=$(PERIOD_PS) SYNTH_RTL_F=$(ROOT)/rtl/svr.f \
	  SYNTH_EXTRA=$(SYN)/svr_top_build.sv SYNTH_ABC_SCRIPT=$(ABC_SCRIPT) \
	  timeout 4h nice -n 5 yosys -q -l $(@D)/yosys.log -c $(SYN)/synth_gate.tcl > /dev/null \
	  || { echo "synth svr_top_build: yosys failed, see $(@D)/yosys.log"; tail -20 $(@D)/yosys.log; exit 1; }
	@echo "synth svr_top_build: netlist written"

# TIMING
$(BUILD)/%/summary.tsv: $(BUILD)/%/netlist.v sta.tcl svr.sdc
	@SYNTH_TOP=$* SYNTH_OUT=$< STA_UNIT=$(patsubst svr_%,%,$*) STA_SDC=svr.sdc STA_SUMMARY=$@ \
	  timeout 2h sta -no_init -no_splash -exit sta.tcl > $(@D)/sta.log 2>&1 \
	  || { echo "sta $*: failed, see $(@D)/sta.log"; tail -20 $(@D)/sta.log; exit 1; }
	@grep -q '^Error' $(@D)/sta.log && { echo "sta $*: errors in $(@D)/sta.log"; rm -f $@; exit 1; } || true
	@test -s $@ || { echo "sta $*: no summary"; exit 1; }

# TIMING AFTER FANOUT REPAIR
$(BUILD)/%/repaired.tsv: $(BUILD)/%/netlist.v sta.tcl svr.sdc
	@SYNTH_TOP=$* SYNTH_OUT=$< STA_UNIT=$(patsubst svr_%,%,$*) STA_SDC=svr.sdc STA_SUMMARY=$@ STA_REPAIR=1 \
	  STA_USAGE=$(@D)/usage.json STA_PARTS="$(STA_PARTS)" timeout 2h openroad -no_init -no_splash -exit sta.tcl > $(@D)/repaired.log 2>&1 \
	  || { echo "openroad $*: failed, see $(@D)/repaired.log"; tail -20 $(@D)/repaired.log; exit 1; }
	@grep -q '^\[ERROR' $(@D)/repaired.log && { echo "openroad $*: errors in $(@D)/repaired.log"; rm -f $@; exit 1; } || true
	@test -s $@ || { echo "openroad $*: no summary"; exit 1; }

# WHOLE BLOCK
# svr_top keeps its hierarchy: only its own logic is synthesized, with the
# units as black boxes, and timing links that glue with the unit netlists.
$(BUILD)/svr_top/glue.v: $(RTL) synth_top.tcl synth_common.tcl
	@mkdir -p $(@D)
	@cd $(ROOT) && SYNTH_OUT=$@ SYNTH_DIR=$(@D) SYNTH_PERIOD_PS=$(PERIOD_PS) SYNTH_RTL_F=$(ROOT)/rtl/svr.f \
	  timeout 1h yosys -q -l $(@D)/glue.log -c $(SYN)/synth_top.tcl > /dev/null \
	  || { echo "synth svr_top: yosys failed, see $(@D)/glue.log"; tail -20 $(@D)/glue.log; exit 1; }
	@echo "synth svr_top: glue netlist written"

$(BUILD)/svr_top/summary.tsv: $(TOP_NETLISTS) sta_top.tcl svr.sdc svr_top.sdc
	@STA_NETLISTS="$(TOP_NETLISTS)" STA_SDC=svr_top.sdc STA_SUMMARY=$@ STA_CELLS=$(@D)/area.rpt \
	  STA_CROSS=$(@D)/cross.tsv timeout 4h sta -no_init -no_splash -exit sta_top.tcl > $(@D)/sta.log 2>&1 \
	  || { echo "sta svr_top: failed, see $(@D)/sta.log"; tail -20 $(@D)/sta.log; exit 1; }
	@! grep -E '^Error|black box|port .* not found' $(@D)/sta.log || { echo "sta svr_top: see $(@D)/sta.log"; rm -f $@; exit 1; }
	@test -s $@ || { echo "sta svr_top: no summary"; exit 1; }

$(BUILD)/svr_top/repaired.tsv: $(TOP_NETLISTS) sta_top.tcl svr.sdc svr_top.sdc
	@STA_NETLISTS="$(TOP_NETLISTS)" STA_SDC=svr_top.sdc STA_SUMMARY=$@ STA_CELLS=$(@D)/area_repaired.rpt \
	  STA_USAGE=$(@D)/usage.json STA_CROSS=$(@D)/cross_repaired.tsv STA_REPAIR=1 timeout 4h openroad -no_init -no_splash -exit sta_top.tcl \
	  > $(@D)/repaired.log 2>&1 \
	  || { echo "openroad svr_top: failed, see $(@D)/repaired.log"; tail -20 $(@D)/repaired.log; exit 1; }
	@! grep -E '^\[ERROR|^Error|black box|port .* not found' $(@D)/repaired.log \
	  || { echo "openroad svr_top: see $(@D)/repaired.log"; rm -f $@; exit 1; }
	@test -s $@ || { echo "openroad svr_top: no summary"; exit 1; }

# LAYOUT
# Each unit goes through the stock flow on its own at the layout build. Two
# units run at once, each on PNR_CORES cores, and each run is given 5 hours.
PNR := $(ROOT)/build/pnr
PNR_CORES ?= 4
PNR_LANES ?= 2
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN)/pnr/config.mk \
  WORK_HOME=$(PNR) NUM_CORES=$(PNR_CORES)

pnr: check-env
	@mkdir -p $(PNR)
	@$(MAKE) --no-print-directory -k -j$(PNR_LANES) $(foreach unit,$(UNITS),$(PNR)/svr_$(unit).flow) || true
	@$(MAKE) --no-print-directory pnr-summary

# The table of the units' last layouts, also on its own
pnr-summary:
	@printf '%-6s %8s %6s %10s %10s %10s %10s\n' unit unrouted drc "setup slow" "hold slow" "setup fast" \
	  "hold fast" | tee $(PNR)/summary.txt
	@for unit in $(UNITS); do \
	  summary=$(PNR)/reports/ihp-sg13g2/svr_$$unit/base/summary.tsv; \
	  routed=$(PNR)/results/ihp-sg13g2/svr_$$unit/base/5_route.odb; \
	  metrics=$(PNR)/logs/ihp-sg13g2/svr_$$unit/base/5_2_route.json; \
	  drc=$$(sed -nE 's/.*"detailedroute__route__drc_errors": *([0-9]+).*/\1/p' $$metrics 2> /dev/null | tail -1 || true); \
	  if [ -e $(PNR)/svr_$$unit.failed ] || [ ! $$summary -nt $$routed ] || [ -z "$$drc" ]; then printf '%-6s %8s\n' $$unit failed; continue; fi; \
	  awk -F'\t' -v unit=$$unit -v drc=$$drc \
	    '{printf "%-6s %8s %6s %10s %10s %10s %10s\n", unit, $$1, drc, $$2, $$3, $$4, $$5}' $$summary; \
	done | tee -a $(PNR)/summary.txt
	@awk 'NR == 1 {next} NF != 7 || $$2 != 0 || $$3 != 0 {bad = 1} \
	  {for (i = 4; i <= 7; i++) if ($$i !~ /^-?[0-9.]+$$/ || $$i + 0 < 0) bad = 1} END {exit bad}' $(PNR)/summary.txt \
	  || { echo "pnr: a unit failed, left nets unrouted, has router DRC violations or negative slack"; exit 1; }

$(PNR)/svr_%.flow: FORCE
	@echo "pnr $*: flow started, log in $(PNR)/svr_$*.log"
	@rm -f $(PNR)/svr_$*.failed
	@UNIT=$* MAKEFLAGS= timeout 5h $(PNR_FLOW) finish > $(PNR)/svr_$*.log 2>&1 \
	  || { echo "pnr $*: flow failed, see $(PNR)/svr_$*.log"; touch $(PNR)/svr_$*.failed; }
	@echo "pnr $*: flow ended"

FORCE:
