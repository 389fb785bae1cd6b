# Layout of one unit of Alphard-PHY on IHP SG13G2

# Unit and build, set by syn/pnr.py
export PLATFORM        = ihp-sg13g2
export DESIGN_NAME     = $(ALP_UNIT)
export DESIGN_NICKNAME = $(ALP_UNIT)_$(ALP_BUILD)

# Sources of the build's file list
ALP_FLIST              = $(ALP_ROOT)/rtl/alp_build_$(ALP_BUILD).f
export VERILOG_FILES   = $(addprefix $(ALP_ROOT)/,$(shell grep -v '^+' $(ALP_FLIST)))
export VERILOG_INCLUDE_DIRS = $(ALP_ROOT)/rtl
export VERILOG_DEFINES = -D ALP_SYNTH $(patsubst +define+%,-D %,$(shell grep '^+define+' $(ALP_FLIST)))
export SDC_FILE        = $(ALP_ROOT)/syn/alp.sdc

# Synthesis for area with Booth multipliers, as in make synth, and the default adders in place
# of the flow's Kogge-Stone adders. The flow flattens the unit, where make synth keeps its
# hierarchy.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS      = -noabc
export SYNTH_OPERATIONS_ARGS = -booth
export ABC_AREA        = 1

# Both sign-off corners
export CORNERS         = slow fast

# Floorplan and placement. alp_tx brings about 1,500 port bits out of a small core, and with
# its hold buffers its two pin edges left global routing over capacity at 45%.
export CORE_UTILIZATION = 45
ifeq ($(ALP_UNIT),alp_tx)
export CORE_UTILIZATION = 35
endif
export PLACE_DENSITY   = 0.60

# Keep the pins off the left and right edges. There the ring connects to every row of the
# Metal1 rails through via stacks, and the router left Metal3 spacing faults between those
# stacks and the pin wires that crossed them. Pins on Metal2 and Metal4 give alp_regs and
# alp_tx enough slots on the two edges that remain.
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
export IO_PLACER_V     = Metal2 Metal4
# The pin placer gathers the pins of alp_tx where its delay lines sit, and global routing then
# ran over capacity there even in a core of 35%. At least three tracks between pins spread
# them along both edges.
ifeq ($(ALP_UNIT),alp_tx)
export PLACE_PINS_ARGS = -exclude left:* -exclude right:* -min_distance 3 -min_distance_in_tracks
endif

# Global routing layers, set in the floorplan and again before global routing
export FASTROUTE_TCL   = $(ALP_ROOT)/syn/pnr/fastroute.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ALP_ROOT)/syn/pnr/fastroute.tcl
# alp_tx keeps the platform's derating of 5% on every layer. Its pin edges need the tracks
# that syn/pnr/fastroute.tcl holds back: with it, global routing of alp_tx still ended with 93
# overflows next to the edges after its pins were spread.
ifeq ($(ALP_UNIT),alp_tx)
export FASTROUTE_TCL   = $(PLATFORM_DIR)/fastroute.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PLATFORM_DIR)/fastroute.tcl
endif

# Timing repair after the clock tree in post_cts.tcl, in place of the flow's own. The flow
# repairs hold against the placement and global-route parasitics. The delay lines of alp_tx
# and alp_deskew and the shadow and transfer registers of alp_regs, chains of flip-flops with
# little logic between them, are repaired to a larger margin, because their hold slack fell by
# up to 0.1 ns from those parasitics to the extracted ones of the sign-off.
export HOLD_SLACK_MARGIN = 0.05
ifneq ($(filter alp_tx alp_deskew alp_regs,$(ALP_UNIT)),)
export HOLD_SLACK_MARGIN = 0.15
endif
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL    = $(ALP_ROOT)/syn/pnr/post_cts.tcl
