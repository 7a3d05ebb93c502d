# A single unit is laid out from this same file by DESIGN_NAME, DESIGN_NICKNAME and
# SYNTH_NETLIST_FILES on the make command line.
export DESIGN_NAME ?= izs_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = asap7

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# SOURCES
# The macro models are left out, so the macros stay black boxes for the libraries below.
RTL_FILE_LIST := $(shell grep -v '^+' $(PROJECT_DIR)/rtl/izs_top.f | grep -v '^rtl/macros/')
export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(RTL_FILE_LIST))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl
export SDC_FILE = $(PROJECT_DIR)/syn/izs_top.sdc

# MACROS
RAM_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
             fakeram7_256x32 fakeram7_128x64 fakeram_512x8
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
# The macro tables end at an input transition of 227 ps, and the libraries set no limit on their
# input pins, so repair and the slew check hold those pins to no limit of their own and the
# timing past the edge is extrapolated. The layout reads copies with the edge as the limit of
# every input pin (syn/macro_slew_libs.tcl), and the final report counts the macro input pins
# over it. The copies are made once, on the first use of the list, when the platform folder is
# known. SDC can set a slew limit only on the design, a clock or a port, and a design limit would
# hold every cell input to 227 ps as well.
export MACRO_SLEW_EDGE = 227
MACRO_LIB_DIR = $(or $(WORK_HOME),.)/macro_libs
MACRO_SOURCE_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
MACRO_SLEW_SCRIPT = tclsh $(PROJECT_DIR)/syn/macro_slew_libs.tcl $(MACRO_LIB_DIR) $(MACRO_SLEW_EDGE)
macro_slew_libs = $(eval macro_slew_libs := $(shell $(MACRO_SLEW_SCRIPT) $(MACRO_SOURCE_LIBS)))$(if \
  $(filter 0,$(.SHELLSTATUS)),,$(error macro libraries with input slew limits not written))$(macro_slew_libs)
export ADDITIONAL_LIBS = $(macro_slew_libs)
# A 10 um halo leaves channels for the wide data buses of the RAM macros, because with 2 um
# global routing of the write packer stopped on congestion at the macro edges.
export MACRO_PLACE_HALO = 10 10
# The 512 tile macros of tree2 leave no room for 10 um halos, and global placement stalls.
# With six passes, global routing of tree2 stopped on congestion within 6 um of the pin edges of
# the tile macros, so they get 5 um.
ifeq ($(DESIGN_NAME),izs_tree2)
export MACRO_PLACE_HALO = 5 5
endif
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
# With six passes, global routing of izs_tree1 and izs_tree2 stopped on congestion between
# macros, so both are placed less densely. The 116 delay-line macros of izs_tree1 also set a
# die of 925 um at 40% utilization, with a clock tree of up to 937 ps, and a smaller die
# shortens it.
ifeq ($(DESIGN_NAME),izs_tree1)
export PLACE_DENSITY = 0.50
export CORE_UTILIZATION = 50
endif
ifeq ($(DESIGN_NAME),izs_tree2)
export PLACE_DENSITY = 0.45
endif
export TNS_END_PERCENT = 100

# TIMING REPAIR
# Slew is repaired with a 10% margin, because a buffer that the last repair put in izs_scrunch
# ended 5 ps over the limit once the routed wires were extracted.
export SLEW_MARGIN = 10
# izs_tree2 ended two pins up to 18 ps over the slew limit at WC with the 10% margin, and one pin
# 12 ps over with 20%, so it keeps 20%. izs_tree1 did worse with 20% than with 10%. A second
# repair_design after the timing repair of global routing, as a POST_GLOBAL_ROUTE_TCL hook, was
# tried in both units and is not used, because each then ended two pins over (izs_tree1 up to
# 6.4 ps, izs_tree2 up to 14.7 ps). In izs_tree1 both pins were ones that the global-route
# estimate had not shown over the limit. In izs_tree2 the same hook with -max_wire_length 200
# left the long net as it was. Timing repair of izs_tree2 without its buffer and split moves
# (SETUP_MOVE_SEQUENCE) still buffered that net, which then ended 51.5 ps over the limit, and
# lost 60 ps of WC setup slack, so that setting was dropped too.
ifeq ($(DESIGN_NAME),izs_tree2)
export SLEW_MARGIN = 20
endif
# With registered inputs izs_tree1 ended one pin 8.3 ps over the slew limit at WC with the 10%
# margin, on 84 um of wire behind an OR5x1, which the sizing of long-wire drivers leaves alone.
# It takes 15%, which that sizing also uses as its threshold.
ifeq ($(DESIGN_NAME),izs_tree1)
export SLEW_MARGIN = 15
endif
# izs_tree2 repairs its wires past 200 um before global routing (syn/long_wire_repair.tcl), and
# met the slew limits with 14.7 ps to spare. izs_tree1 ended 65 pins over the slew limit, up to
# 56.3 ps, and 39.5 ps short of setup at WC with that repair, which changed 5,233 of its nets.
# It sizes up only the buffers and inverters before long wires after global routing instead
# (syn/long_wire_drivers.tcl), and met the slew limits with 10.0 ps to spare.
ifeq ($(DESIGN_NAME),izs_tree2)
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_DIR)/syn/long_wire_repair.tcl
endif
# izs_wdma ended one pin over the slew limit on a driver of six RAM macros, so it takes the
# driver sizing of izs_tree1 too.
ifneq ($(filter $(DESIGN_NAME),izs_tree1 izs_wdma),)
export POST_GLOBAL_ROUTE_TCL = $(PROJECT_DIR)/syn/long_wire_drivers.tcl
endif
# Hold is repaired to 10 ps over zero, because repair at a zero margin left ends a fraction of a
# picosecond short once the routed wires were extracted.
export HOLD_SLACK_MARGIN = 10
# izs_wdma with the floorplan hook below ended short of hold at BC after extraction, by 3.2 ps
# with a margin of 10 and by 4.0 ps with 20, each on an input path with no hold buffer. It met
# with 15.
ifeq ($(DESIGN_NAME),izs_wdma)
export HOLD_SLACK_MARGIN = 15
endif
# The global-route estimate puts the clock of izs_wdma and izs_scrunch 90 to 140 ps later than
# extraction does, so input paths padded for hold then miss setup at WC. Timing repair aims at
# 150 ps of setup slack in both. izs_scrunch met hold at BC only once its inputs were registered,
# and a hold margin of 20 ps had made it worse.
ifneq ($(filter $(DESIGN_NAME),izs_wdma izs_scrunch),)
export SETUP_SLACK_MARGIN = 150
endif

# FLOORPLAN REPAIR
# The timing repair at the end of the floorplan runs before any stage sets the dont-use list, and
# in izs_wdma it left 1,962 cells of types that synthesis and the platform both exclude. Three
# INVxp33 drivers among them, which later repairs moved away from their loads, ended up to
# 221 ps over the slew limit at WC. The hook sets the list before that repair. Only izs_wdma
# takes it, because the other blocks met every check without it and were not laid out with it.
ifeq ($(DESIGN_NAME),izs_wdma)
export PRE_FLOORPLAN_TCL = $(PROJECT_DIR)/syn/floorplan_dont_use.tcl
endif

# REPORTS
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/final_corners.tcl
