SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
TOP ?= svr_top_build
BUILD := $(ROOT)/build/gate/$(TOP)
NETLIST := $(ROOT)/build/syn/$(TOP)/netlist.v
KIT_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
MACROS := $(addprefix $(ROOT)/dv/macros/,$(shell cat $(ROOT)/dv/macros/svr_macros.f))
export TMPDIR := /tmp

# DATA OUTPUTS
# Payloads that may stay unknown after reset while the valid that qualifies them is low
DATA_svr_top_build := s_axil_bresp s_axil_rdata s_axil_rresp m_axi_awid m_axi_awaddr m_axi_awlen m_axi_awsize \
  m_axi_awburst m_axi_awcache m_axi_awprot m_axi_wdata m_axi_wstrb m_axi_wlast
DATA_svr_rsmp := beat_o cap_o

.PHONY: all netlist reset

all: reset

# The small build comes from make -C syn gate-netlist, a unit from its make synth netlist
netlist:
	$(MAKE) --no-print-directory -C $(ROOT)/syn check-env $(NETLIST)

$(NETLIST): netlist

# CELL MODELS
# Icarus refuses the edge-sensitive paths in the specify blocks of the kit's models.
# A copy without the blocks is simulated, with the delayed nets of the timing checks
# replaced by the pins they delay.
$(ROOT)/build/gate/sg13g2_stdcell.v: $(KIT_CELLS)/sg13g2_stdcell.v
	@mkdir -p $(@D)
	sed -e '/^\s*specify/,/^\s*endspecify/d' -e 's/\bdelayed_\([A-Za-z0-9_]*\)/\1/g' $< > $@

# RESET FROM UNKNOWN STATE
reset: $(NETLIST) $(ROOT)/build/gate/sg13g2_stdcell.v
	@command -v iverilog > /dev/null || { echo "gate: iverilog not found"; exit 1; }
	@mkdir -p $(BUILD)
	python3 $(ROOT)/dv/gate/reset_bench.py $(NETLIST) $(BUILD)/reset_tb.v $(DATA_$(TOP))
	@start=$$(date +%s); iverilog -g2012 -o $(BUILD)/reset.vvp -s svr_gate_reset_tb \
	  $(ROOT)/build/gate/sg13g2_stdcell.v $(KIT_CELLS)/sg13g2_udp.v $(MACROS) $(NETLIST) $(BUILD)/reset_tb.v \
	  > $(BUILD)/reset_build.log 2>&1 || { tail -20 $(BUILD)/reset_build.log; exit 1; }; \
	  echo "gate $(TOP): netlist compiled in $$(( $$(date +%s) - start )) s"
	@! grep -i "warning.*port\|error" $(BUILD)/reset_build.log || { echo "gate $(TOP): see $(BUILD)/reset_build.log"; exit 1; }
	@start=$$(date +%s); timeout 3600 vvp -n $(BUILD)/reset.vvp > $(BUILD)/reset.log 2>&1 || true; \
	  echo "gate $(TOP): reset run took $$(( $$(date +%s) - start )) s"
	@grep -E '^(unknown|PASS|FAIL)' $(BUILD)/reset.log
	@grep -q '^PASS' $(BUILD)/reset.log
