# Synthesis of one receiver for the gate-level check

include $(dir $(lastword $(MAKEFILE_LIST)))../../syn/flow/config.mk

# Add every macro that one receiver instantiates
MGO_MACROS := $(sort $(MGO_MACROS) RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_1024x8_c2_bm_bist)

# Give abc the period, which the flow cannot read from an SDC that sets it through a variable
export ABC_CLOCK_PERIOD_IN_PS ?= 12500

# Let the FFT twiddle tables (two constant tables of 512 x 16) through the flow's memory
# guard. They are read-only and become logic, and no writable array is larger than 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 8192
