# Hold repair after the clock tree

# Repair hold once more with room for more buffers. The flow's own repair
# stops at buffers for a fifth of the cells, which is too few where every
# write-data and address pin of a RAM macro needs padding to meet its 50 ps
# hold time at the fast corner (the replay buffer has 16 macros).
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose

# Legalize the new buffers
detailed_placement
check_placement -verbose
