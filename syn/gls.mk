# Gate-level check of one receiver, outside CI

.PHONY: gls

# Synthesize mgo_rx_core with the layout flow (or take MGO_GLS_NETLIST), play a recorded packet into it
# in Icarus and compare every output with the RTL's
gls:
	@MGO_GLS_BUILD=$${MGO_GLS_BUILD:-$(BUILD)/gls} dv/gls/run.sh
