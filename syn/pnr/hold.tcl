# the clock tree step stops hold repair at a buffer count of a fifth of the design,
# which is too few where wide input ports feed RAM write data directly
repair_timing -hold -hold_margin 0 -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
