# Layout of the receiver or one of its units on IHP SG13G2

MGO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
MGO_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
MGO_SDC := $(MGO_ROOT)/syn/mgo.sdc

# Pick the top module, the receiver unless PNR_DESIGN names a unit
PNR_DESIGN ?= mgo_rx_core
export DESIGN_NAME = $(PNR_DESIGN)
export DESIGN_NICKNAME = $(PNR_DESIGN)
export PLATFORM = ihp-sg13g2

# Point at sources and constraints
export VERILOG_FILES = $(addprefix $(MGO_ROOT)/,$(shell cat $(MGO_ROOT)/rtl/mgo_ofdmrx.f))
export VERILOG_DEFINES = -D MGO_IHP_MACROS -D MGO_IHP_CELLS
export SDC_FILE = $(MGO_SDC)

# Synthesize with slang.
# The flow cannot read the period from the SDC's variable, so it is taken here for abc.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ABC_CLOCK_PERIOD_IN_PS := $(shell awk '$$1 == "set" && $$2 == "clock_period" { print $$3 * 1000 }' $(MGO_SDC))

# Allow arrays up to 8,192 bits.
# The flow counts constant tables as memories, and the FFT twiddle table (512 x 16) and the
# fine timing reciprocal table (256 x 17) exceed 4,096 bits. Both map to logic. Every RAM
# over 4,096 bits is an SRAM macro behind the wrapper.
export SYNTH_MEMORY_MAX_BITS = 8192

# Keep the units of the receiver as modules in make pnr, so that the synthesis report counts
# each unit. Other users of this config get a flat netlist unless they set MGO_KEEP_UNITS.
# The front end names a module after its instance path, so the names are spelled out.
MGO_KEEP_UNITS ?=
MGO_UNITS_mgo_rx_core = cfg seq ingress detect derot finetime fft chanest pilot eq egress
export SYNTH_KEEP_MODULES = $(if $(MGO_KEEP_UNITS),$(foreach u,$(MGO_UNITS_$(PNR_DESIGN)),mgo_$(u)$$mgo_rx_core.u_$(u)))

# List the macros each top holds
MGO_MACROS_mgo_rx_core = RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x8_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_2P_64x32_c2
MGO_MACROS_mgo_fft = RM_IHPSG13_1P_256x64_c2_bm_bist
MGO_MACROS_mgo_cfg = RM_IHPSG13_1P_1024x8_c2_bm_bist
MGO_MACROS_mgo_finetime = RM_IHPSG13_1P_64x64_c2_bm_bist
MGO_MACROS_mgo_egress = RM_IHPSG13_2P_64x32_c2
MGO_MACROS = $(MGO_MACROS_$(PNR_DESIGN))

# Add the macro views
export ADDITIONAL_LEFS = $(foreach m,$(MGO_MACROS),$(MGO_SRAM)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(MGO_MACROS),$(MGO_SRAM)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(MGO_MACROS),$(MGO_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(MGO_MACROS),$(MGO_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(MGO_MACROS),$(MGO_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)
export CORNERS = slow fast

# Size the floorplan and power grid
export CORE_UTILIZATION = 40

# Widen the egress core to half its height.
# Its two-port macros are 703 um wide, more than a square core at 40 % leaves inside the halo.
MGO_ASPECT_RATIO_mgo_egress = 0.5
export CORE_ASPECT_RATIO = $(or $(MGO_ASPECT_RATIO_$(PNR_DESIGN)),1.0)
export CORE_MARGIN = 20
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(MGO_ROOT)/syn/flow/pdn.tcl
export FASTROUTE_TCL = $(MGO_ROOT)/syn/flow/fastroute.tcl

# Repair timing.
# Hold is repaired to 0.3 ns and checked by make pnr at 0.2 ns. The repair runs before detailed
# routing, whose parasitics take a few tens of picoseconds from some hold paths.
export HOLD_SLACK_MARGIN = 0.3
MGO_HOLD_CHECK_MARGIN = 0.2
export TNS_END_PERCENT = 100
export MGO_MAX_BUFFER_PERCENT = 50
export PRE_CTS_TCL = $(MGO_ROOT)/syn/flow/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(MGO_ROOT)/syn/flow/repair.tcl

# Skip the repair on global routes for the egress.
# The global router's incremental reroute in that repair stops on a tone FIFO net with GRT-0183
# (heap underflow in 3D maze routing, an open OpenROAD fault). Hold is then repaired at CTS only,
# and make pnr checks it after detailed route as for every other top.
MGO_SKIP_GRT_REPAIR_mgo_egress = 1
export SKIP_INCREMENTAL_REPAIR = $(or $(MGO_SKIP_GRT_REPAIR_$(PNR_DESIGN)),0)

# Report slack per corner after each stage
MGO_CORNERS_TCL := $(MGO_ROOT)/syn/flow/corners.tcl
export POST_FLOORPLAN_TCL = $(MGO_CORNERS_TCL)
export POST_DETAIL_PLACE_TCL = $(MGO_CORNERS_TCL)
export POST_CTS_TCL = $(MGO_CORNERS_TCL)
export POST_GLOBAL_ROUTE_TCL = $(MGO_CORNERS_TCL)
export POST_FINAL_REPORT_TCL = $(MGO_CORNERS_TCL)
