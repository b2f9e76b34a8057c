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

.PHONY: all netlist reset top

all: reset top

# The small build comes from make -C syn gate-netlist, a unit from its make synth netlist
netlist:
	$(MAKE) --no-print-directory -C $(ROOT)/syn check-env $(NETLIST)

# CELL MODELS
# Icarus refuses the edge-sensitive paths in the specify blocks of the kit's models.
# A copy without the blocks is simulated, with the delayed nets of the timing checks
# replaced by the pins they delay.
$(ROOT)/build/gate/sg13g2_stdcell.v: $(KIT_CELLS)/sg13g2_stdcell.v
	@mkdir -p $(@D)
	sed -e '/^\s*specify/,/^\s*endspecify/d' -e 's/\bdelayed_\([A-Za-z0-9_]*\)/\1/g' $< > $@

# RESET FROM UNKNOWN STATE
reset: netlist $(ROOT)/build/gate/sg13g2_stdcell.v
	@command -v iverilog > /dev/null || { echo "gate: iverilog not found"; exit 1; }
	@mkdir -p $(BUILD)
	python3 $(ROOT)/dv/gate/reset_bench.py $(NETLIST) $(BUILD)/reset_tb.v $(TOP) $(DATA_$(TOP))
	@start=$$(date +%s); iverilog -g2012 -o $(BUILD)/reset.vvp -s svr_gate_reset_tb \
	  $(ROOT)/build/gate/sg13g2_stdcell.v $(KIT_CELLS)/sg13g2_udp.v $(MACROS) $(NETLIST) $(BUILD)/reset_tb.v \
	  > $(BUILD)/reset_build.log 2>&1 || { tail -20 $(BUILD)/reset_build.log; exit 1; }; \
	  echo "gate $(TOP): netlist compiled in $$(( $$(date +%s) - start )) s"
	@! grep -i "warning.*port\|error" $(BUILD)/reset_build.log || { echo "gate $(TOP): see $(BUILD)/reset_build.log"; exit 1; }
	@start=$$(date +%s); timeout 3600 vvp -n $(BUILD)/reset.vvp > $(BUILD)/reset.log 2>&1 || true; \
	  echo "gate $(TOP): reset run took $$(( $$(date +%s) - start )) s"
	@grep -E '^(unknown|PASS|FAIL)' $(BUILD)/reset.log
	@grep -q '^PASS' $(BUILD)/reset.log

# TOP-LEVEL TESTS ON THE NETLIST
# The top-level testbench is built in Verilator on the netlist of the small build, with
# svr_top_gate.sv standing in for svr_top. Verilator runs two-state, so unknown values
# are checked only by the reset run above.
GATE_TESTS ?= regs:1 track_bpsk1:8
TOP_BUILD := $(ROOT)/build/gate/top
TOP_BIN := $(TOP_BUILD)/small/svr_tb_top
GATE_RTL := rtl/svr_pkg.sv build/gate/sg13g2_stdcell.v $(KIT_CELLS)/sg13g2_udp.v \
  $(addprefix dv/macros/,$(shell cat $(ROOT)/dv/macros/svr_macros.f)) build/syn/svr_top_build/netlist.v \
  dv/gate/svr_top_gate.sv
JOBS ?= 2

$(TOP_BIN): $(ROOT)/build/syn/svr_top_build/netlist.v $(ROOT)/build/gate/sg13g2_stdcell.v svr_top_gate.sv
	@rm -f $@
	$(MAKE) --no-print-directory -C $(ROOT)/dv/top BUILD=$(TOP_BUILD) RTL_LIST="$(GATE_RTL)" JOBS=$(JOBS) $@

top: netlist $(ROOT)/build/gate/sg13g2_stdcell.v
	@test "$(TOP)" = svr_top_build || { echo "gate: the top-level tests run on the small build only"; exit 1; }
	@$(MAKE) --no-print-directory $(TOP_BIN)
	@pass=0; fail=0; \
	for run in $(GATE_TESTS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(TOP_BUILD)/$$test-$$seed.log; start=$$(date +%s); \
	  timeout 14400 $(TOP_BIN) +test=$$test +seed=$$seed +verilator+seed+$$seed > $$log 2>&1 && rc=0 || rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc = 0 ] && grep -q "^TEST $$test PASS" $$log && ! grep -q "Assertion failed\|%Error" $$log; then \
	    pass=$$((pass + 1)); echo "PASS gate $$test seed $$seed ($$seconds s)"; \
	  else fail=$$((fail + 1)); echo "FAIL gate $$test seed $$seed, exit $$rc ($$seconds s, see $$log)"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail = 0 ]
