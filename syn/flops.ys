# Flop netlist of one receiver

# Keep every clock gate as a cell, so that its gclk stays a net of its own
read_slang -f rtl/mgo_ofdmrx.f --top mgo_rx_core --blackboxed-module mgo_clock_gate
hierarchy -check -top mgo_rx_core

# Stop after the word-level passes, which keep the flop widths
synth -flatten -top mgo_rx_core -noalumacc -noshare -run :fine

# Map small arrays to flops and keep the SRAM wrapper arrays as memories
memory_map t:$mem_v2 n:*.g_large.mem_q %d
opt -fast
opt_clean -purge
