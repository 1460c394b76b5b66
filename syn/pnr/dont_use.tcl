# the floorplan step repairs timing before any later step sets the cells to avoid
set_dont_use $::env(DONT_USE_CELLS)
