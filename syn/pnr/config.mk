export PLATFORM = ihp-sg13g2
export DESIGN_NAME = svr_$(UNIT)
export DESIGN_NICKNAME = svr_$(UNIT)

PNR_DIR := $(dir $(DESIGN_CONFIG))
RTL_DIR := $(abspath $(PNR_DIR)/../../rtl)

# SOURCES
# The file lists are expanded here because the flow hands slang a plain list.
svr_sources = $(foreach entry,$(filter-out -F,$(if $(1),$(file < $(1)))),$(if $(filter %.f,$(entry)),$(call svr_sources,$(dir $(1))$(entry)),$(dir $(1))$(entry)))

export VERILOG_FILES = $(call svr_sources,$(RTL_DIR)/svr.f)
export VERILOG_DEFINES = -D SVR_SRAM_MACROS
export VERILOG_TOP_PARAMS = Cfg svr_pkg::SvrCfgLayout
export SDC_FILE = $(PNR_DIR)svr.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Constant case tables are inferred by Yosys as ROMs, and the flow's memory
# limit counts ROMs too. For the two units that hold such a table it is raised
# to the size of the table: the resampler's polyphase taps (128 x 188) and the
# transform's coarse twiddles (128 x 33 after constant bits are dropped).
ifeq ($(UNIT),rsmp)
export SYNTH_MEMORY_MAX_BITS = 24064
endif
ifeq ($(UNIT),fft)
export SYNTH_MEMORY_MAX_BITS = 4224
endif

# SRAM MACROS
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export ADDITIONAL_LEFS = $(wildcard $(SRAM_DIR)/lef/RM_IHPSG13_*.lef)
export ADDITIONAL_GDS = $(wildcard $(SRAM_DIR)/gds/RM_IHPSG13_*.gds)
export ADDITIONAL_SLOW_LIBS = $(wildcard $(SRAM_DIR)/lib/RM_IHPSG13_*_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(wildcard $(SRAM_DIR)/lib/RM_IHPSG13_*_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(wildcard $(SRAM_DIR)/lib/RM_IHPSG13_*_fast_1p32V_m55C.lib)
export PDN_TCL = $(PNR_DIR)pdn.tcl

# CORNERS
export CORNERS = slow fast
# The repair aims past zero, because routed parasitics took up to 0.24 ns of
# setup and of hold slack from the figures after global routing.
export SETUP_SLACK_MARGIN = 0.3
export HOLD_SLACK_MARGIN = 0.3

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export CORE_MARGIN = 20
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 20 20

# HOOKS
export PRE_IO_PLACEMENT_TCL = $(PNR_DIR)io.tcl
export PRE_CTS_TCL = $(PNR_DIR)cts.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_DIR)repair.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)report.tcl
