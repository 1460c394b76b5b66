export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# slow corner for optimization, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_256x256.lib \
  $(LIB_DIR)/fakeram7_64x256.lib \
  $(LIB_DIR)/fakeram7_128x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# floorplan; the reset synchronizer and the mask fork are too small for the
# power straps at any utilization, so they get a fixed core
ifneq ($(filter $(PNR_UNIT),egb_reset_sync egb_mask_fork),)
export DIE_AREA = 0 0 30 30
export CORE_AREA = 2 2 28 28
else
export CORE_UTILIZATION = 40
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# the platform's list, and XOR2x2 and XNOR2x2, whose fast-corner Liberty lacks an
# arc of the slow one; override keeps the platform from setting the list anew
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* XOR2x2_* XNOR2x2_*

# hold repaired with 5 ps to spare, because the detailed route moves a few
# output paths that global routing left at a slack of zero
export HOLD_SLACK_MARGIN = 5

# hooks
export PRE_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))dont_use.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
