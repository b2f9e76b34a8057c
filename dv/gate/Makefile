SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
BUILD := $(ROOT)/build/gate
NETLIST := $(ROOT)/build/syn/svr_top_build/netlist.v
KIT_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
MACROS := $(addprefix $(ROOT)/dv/macros/,$(shell cat $(ROOT)/dv/macros/svr_macros.f))
export TMPDIR := /tmp

.PHONY: all netlist reset

all: reset

netlist:
	$(MAKE) --no-print-directory -C $(ROOT)/syn gate-netlist

$(NETLIST): netlist

# CELL MODELS
# Icarus refuses the edge-sensitive paths in the specify blocks of the kit's models.
# A copy without the blocks is simulated, with the delayed nets of the timing checks
# replaced by the pins they delay.
$(BUILD)/sg13g2_stdcell.v: $(KIT_CELLS)/sg13g2_stdcell.v
	@mkdir -p $(@D)
	sed -e '/^\s*specify/,/^\s*endspecify/d' -e 's/\bdelayed_\([A-Za-z0-9_]*\)/\1/g' $< > $@

# RESET FROM UNKNOWN STATE
reset: $(NETLIST) $(BUILD)/sg13g2_stdcell.v
	@command -v iverilog > /dev/null || { echo "gate: iverilog not found"; exit 1; }
	@start=$$(date +%s); iverilog -g2012 -o $(BUILD)/reset.vvp -s svr_gate_reset_tb \
	  $(BUILD)/sg13g2_stdcell.v $(KIT_CELLS)/sg13g2_udp.v $(MACROS) $(NETLIST) $(ROOT)/dv/gate/svr_gate_reset_tb.sv \
	  > $(BUILD)/reset_build.log 2>&1 || { tail -20 $(BUILD)/reset_build.log; exit 1; }; \
	  echo "gate: netlist compiled in $$(( $$(date +%s) - start )) s"
	@! grep -i "warning.*port\|error" $(BUILD)/reset_build.log || { echo "gate: port mismatch, see $(BUILD)/reset_build.log"; exit 1; }
	@start=$$(date +%s); timeout 3600 vvp -n $(BUILD)/reset.vvp > $(BUILD)/reset.log 2>&1 || true; \
	  echo "gate: reset run took $$(( $$(date +%s) - start )) s"
	@grep -E '^(unknown|PASS|FAIL)' $(BUILD)/reset.log | head -25
	@grep -q '^PASS' $(BUILD)/reset.log
