# Layout of one receiver on IHP SG13G2

MGO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
MGO_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export DESIGN_NAME = mgo_rx_core
export DESIGN_NICKNAME = mgo_rx_core
export PLATFORM = ihp-sg13g2

# Point at sources and constraints
export VERILOG_FILES = $(addprefix $(MGO_ROOT)/,$(shell cat $(MGO_ROOT)/rtl/mgo_ofdmrx.f))
export VERILOG_DEFINES = -D MGO_IHP_MACROS -D MGO_IHP_CELLS
export SDC_FILE = $(MGO_ROOT)/syn/mgo.sdc

# Synthesize with slang
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096

# Add the macros of one receiver (FFT banks, estimate store, tone map)
MGO_MACROS = RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x8_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach m,$(MGO_MACROS),$(MGO_SRAM)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(MGO_MACROS),$(MGO_SRAM)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(MGO_MACROS),$(MGO_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(MGO_MACROS),$(MGO_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(MGO_MACROS),$(MGO_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
export CORNERS = slow fast

# Size the floorplan and power grid
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(MGO_ROOT)/syn/flow/pdn.tcl

# Repair timing
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100
