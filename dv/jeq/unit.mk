# Equalizer unit tests: one entry name:tbtop:plusargs each (plusargs comma-separated), built from
# dv/jeq/*/tbtop.f. Each testbench of dv/jeq/unit/ lists its tests in a fragment beside it.
include $(sort $(wildcard dv/jeq/unit/*.mk))
