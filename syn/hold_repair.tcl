# Extra hold repair after clock tree synthesis
# A macro data pin holds for 50 ps behind about 170 ps of clock tree, and several units feed macros
# straight from their ports, where the minimum input delay is 50 ps. That takes more hold buffers
# than the flow's own repair may add, so we repair hold again here with a higher buffer limit.
estimate_parasitics -placement
repair_timing -hold -hold_margin 0 -max_buffer_percent 80 -verbose
detailed_placement
check_placement -verbose
