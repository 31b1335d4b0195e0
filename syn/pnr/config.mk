export PLATFORM    = asap7
# hbv_fmul, or hbv_top at four contexts, which takes hbv_fmul as a macro from its own run
export DESIGN_NAME ?= hbv_fmul
export SDC_FILE    = $(dir $(DESIGN_CONFIG))constraint.sdc

export CORNER  = WC
export CORNERS = WC BC

# REGISTER-FILE MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_128x64.lib
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FIELD UNIT AS A MACRO OF THE TOP
ifeq ($(DESIGN_NAME),hbv_top)
export FMUL_RESULTS ?= $(WORK_HOME)/../hbv_fmul/results/asap7/hbv_fmul/base
export ADDITIONAL_LEFS += $(FMUL_RESULTS)/hbv_fmul.lef
export WC_LIB_FILES    += $(FMUL_RESULTS)/hbv_fmul_WC.lib
export BC_LIB_FILES    += $(FMUL_RESULTS)/hbv_fmul_BC.lib
export ADDITIONAL_GDS   = $(FMUL_RESULTS)/6_final.gds
# The platform's grid with M7 stripes over the core and over hbv_fmul, dropped to its M6 power pins
export PDN_TCL          = $(dir $(DESIGN_CONFIG))pdn_top.tcl
# Every macro placed by script: hbv_fmul in the lower left corner, its pins facing the core, the
# operand store to its right and the pair store above it
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macro_top.tcl
# The core holds hbv_fmul (454 um square), 156 register files in lines with their gaps and
# channels (some 110,000 um2) and the standard cells, about 34,000 um2 after synthesis and some
# 60,000 um2 after repair, clock tree and hold buffers. The cells then fill about a third of the
# 190,000 um2 left to them, which leaves the router room for the wide buses. The die grew by 10 um
# each way with hbv_fmul's eight Jacobi engines, because macro_top.tcl keeps its channels and the
# operand store and the third line of the pair store then ran past the core of 760 by 668 um.
export DIE_AREA  = 0 0 770 678
export CORE_AREA = 2.16 2.16 767.84 675.84
# Rows stop 3.24 um from a macro, so that the pin gaps of the register files keep no rows
export MACRO_ROWS_HALO_X = 3.24
# Ports on the top edge alone, over the host side's units, at least 0.5 um apart. At the default
# of two tracks the pin placer packed the AXI data buses, some 400 ports, into 45 um over the
# host side's register files, and detailed routing stalled below them with 2,100 violations.
export PLACE_PINS_ARGS = -exclude left:* -exclude bottom:* -exclude right:* -min_distance 0.5
# The lane muxes and transport registers beside the operand store spread wider than the
# default, where the router found the channels between the lines full. At 0.55 a netlist with the
# descriptor head checks left 273 violations by the left end of the second operand-store line.
export PLACE_DENSITY = 0.45
# A second hold and setup pass after the clock tree, with a larger budget of buffers
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))cts_top.tcl
# No repair on global routes. On trials of the transport registers it added 85,000 to 95,000
# buffers (long wires and nets over the macros), and the incremental route that follows then
# stopped on congestion beside hbv_fmul's right edge.
export SKIP_INCREMENTAL_REPAIR = 1
endif

# FIELD UNIT ALONE: its signal wires and its grid (the platform's, up to M6) stay at or below M6, so
# that its abstract leaves M7 free for the top's grid and wires over it
# (one routing layer fewer than the platform's M7, so its core is less full)
ifeq ($(DESIGN_NAME),hbv_fmul)
export MAX_ROUTING_LAYER = M6
export CORE_UTILIZATION  = 45
# Pins on its right and top edges alone, which face the core of the top, where hbv_fmul sits in the
# lower left corner (macro_top.tcl). With pins on all four edges, those facing the die's
# edges went round the macro, over 2 ns of wire at the top's placement.
export PLACE_PINS_ARGS   = -exclude left:* -exclude bottom:*
# Each bus on the edge that faces its partner in the top (see the file)
export PRE_IO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))pins_fmul.tcl
endif

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# HOLD
# Repair after the clock tree and on global routes keeps 15 ps of hold in hand: with none, hbv_fmul
# missed hold at BC by 2.5 ps after detailed routing and extraction
export HOLD_SLACK_MARGIN = 15
# The top keeps 40 ps, as it has no repair on global routes: with 15 ps it missed hold at BC by up
# to 21.4 ps on the global routes
ifeq ($(DESIGN_NAME),hbv_top)
export HOLD_SLACK_MARGIN = 40
endif

# SIGN-OFF FIGURES
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
