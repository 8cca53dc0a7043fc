# OpenROAD flow configuration of Cumbrae-DDRC on ASAP7 (CMB_BUILD = server, edge or dual)
export DESIGN_NAME     = cmb_ddrc
export DESIGN_NICKNAME = cmb_ddrc_$(CMB_BUILD)
export PLATFORM        = asap7

export VERILOG_FILES      = $(addprefix $(CMB_TOP)/,$(shell cat $(CMB_TOP)/rtl/cmb_ddrc_$(CMB_BUILD).f))
export VERILOG_DEFINES    = -D CMB_USE_MACROS
export VERILOG_TOP_PARAMS = Edge $(if $(filter edge,$(CMB_BUILD)),1,0) Channels $(if $(filter dual,$(CMB_BUILD)),2,1)
export SDC_FILE           = $(CMB_TOP)/syn/constraints.sdc
export CMB_PORT_BUDGET    = $(CMB_TOP)/syn/port_budget.txt

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE     =
export DFF_MAP_FILE       = $(CMB_TOP)/syn/dff_map.v

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55

# make pnr: the flow's final report merges the corners, so add one per corner
export POST_FINAL_REPORT_TCL = $(CMB_TOP)/syn/corners.tcl

# make synth-unit: one unit alone, taken from its instance in the build
ifneq ($(CMB_UNIT),)
export DESIGN_NICKNAME       = cmb_ddrc_$(CMB_BUILD)_$(CMB_UNIT)
export CMB_UNIT
export SYNTH_CANONICALIZE_TCL = $(CMB_TOP)/syn/unit_top.tcl

# A unit alone has thousands of ports (the data path about 5,000). Its die is the
# larger of what its cells need at 25% and what its pins need (syn/unit_floorplan.tcl),
# and the pins go on two layers in each direction.
export CORE_UTILIZATION  = 25
export IO_PLACER_H       = M4 M6
export IO_PLACER_V       = M5 M7
export CMB_PIN_LAYERS    = $(IO_PLACER_H) $(IO_PLACER_V)
export PRE_FLOORPLAN_TCL = $(CMB_TOP)/syn/unit_floorplan.tcl

# Every macro has all its pins on one side edge. With a 2 um halo the port's two
# write-buffer macros were placed pin edge to pin edge across a 4 um channel, where
# global routing could not fan out their 1,600 pins, so units keep 8 um beside them.
export MACRO_PLACE_HALO = 8 2

# Hold repair after clock tree synthesis left 2 to 3 ps of hold and removal at BC on the
# timing engine and the sequencer, where the routed wires added what placement did not
# show, so units repair hold with a margin.
export HOLD_SLACK_MARGIN = 20

# The arbiter's ready outputs are due at 45% of the period, at the end of its
# pick. Placement adds pin buffers and wire there that synthesis did not see,
# and the resizer leaves a path alone while it has any slack, so the arbiter's
# layout repairs setup with a margin.
ifeq ($(CMB_UNIT),cmb_port_arb)
export SETUP_SLACK_MARGIN = 100
endif

# The AXI port writes the lines returned by the data paths into its return-bank macros
# straight from its pins, whose minimum delay is 0, so about 1,200 macro inputs need hold
# buffers after clock tree synthesis. The flow's own repair stops at 20% of the instances
# in new buffers with the worst input still 47 ps short, so the port runs that repair
# itself (syn/cts_repair.tcl) with room for twice as many.
ifeq ($(CMB_UNIT),cmb_axi_port)
export SKIP_CTS_REPAIR_TIMING    = 1
export POST_CTS_TCL              = $(CMB_TOP)/syn/cts_repair.tcl
export CMB_REPAIR_BUFFER_PERCENT = 40
endif

# The two-channel data path has 7,400 pins around a die sized for them at 4% cell use.
# At the common density its cells sat in one small block, and global routing overflowed
# where the pin nets met it, so the placer spreads them wider.
ifeq ($(CMB_UNIT)-$(CMB_BUILD),cmb_datapath-dual)
export PLACE_DENSITY = 0.25

# The pin placer packs pins two tracks apart on the edges nearest the cells, and it put
# 4,800 of the 7,400 pins on the left edge (M4 and M6 full along most of it) and most of
# the rest on the bottom. Five tracks apart, the slots of the die hold the pins only if
# every edge takes a share, and the horizontal routes leave the left edge between pins.
export PLACE_PINS_ARGS = -min_distance 5 -min_distance_in_tracks
endif

# The two-channel AXI port takes its pin delays from the build's flat netlist
ifeq ($(CMB_UNIT)-$(CMB_BUILD),cmb_axi_port-dual)
export CMB_PORT_DELAYS = $(CMB_TOP)/syn/port_delays_dual.sdc

# Keep 12 um between the return-bank register files stacked in a column, so that routes
# on M2 and M4 can cross the column between them. The macros block M1 to M4, and with the
# common 2 um the only horizontal layer across a column of them was M6.
export MACRO_PLACE_HALO = 8 6
endif
endif
