# =============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# =============================================================================

SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

export TMPDIR = /tmp

# -----------------------------------------------------------------------------
# Design and parameter point
# -----------------------------------------------------------------------------
export PLATFORM    = asap7
export DESIGN_NAME ?= inv_fce_lookup
export INV_LIST    ?= inv_fce_lookup.f
export INV_POINT   ?= default

#                    NUM_BANKS  BANK_ENTRIES  TCAM_ENTRIES  TCAM_SLICE_BITS
POINT_min           := 2        1024          64            8
POINT_default       := 4        8192          512           8
POINT_max           := 8        16384         2048          8
POINT_slice4        := 4        8192          512           4
POINT_max_slice4    := 8        16384         2048          4

POINT_VALUES := $(POINT_$(INV_POINT))
ifeq ($(words $(POINT_VALUES)),0)
  $(error unknown INV_POINT $(INV_POINT))
endif

NUM_BANKS       := $(word 1,$(POINT_VALUES))
BANK_ENTRIES    := $(word 2,$(POINT_VALUES))
TCAM_ENTRIES    := $(word 3,$(POINT_VALUES))
TCAM_SLICE_BITS := $(word 4,$(POINT_VALUES))
RULE_IDS        := $(shell echo $$(( $(NUM_BANKS) * $(BANK_ENTRIES) + $(TCAM_ENTRIES) )))

# A unit top takes the subset of these it declares, the rest are ignored.
# The ternary slice, priority tree and updater name their size ENTRIES and
# SLICE_BITS, so a split layout of the ternary unit gets the point that way.
export VERILOG_TOP_PARAMS = NUM_BANKS $(NUM_BANKS) BANK_ENTRIES $(BANK_ENTRIES) \
                            TCAM_ENTRIES $(TCAM_ENTRIES) \
                            TCAM_SLICE_BITS $(TCAM_SLICE_BITS) RULE_IDS $(RULE_IDS) \
                            ENTRIES $(TCAM_ENTRIES) SLICE_BITS $(TCAM_SLICE_BITS)

export DESIGN_NICKNAME = $(DESIGN_NAME)
export FLOW_VARIANT    = $(INV_POINT)

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# A layout reads a snapshot of rtl/, so edits made during a run cannot
# restart its synthesis.
export INV_RTL_DIR ?= $(REPO_DIR)/rtl

FLIST := python3 $(REPO_DIR)/scripts/flist.py --allow-missing $(INV_RTL_DIR)/$(INV_LIST)

export SYNTH_HDL_FRONTEND    = slang
export VERILOG_FILES        := $(shell $(FLIST) 2>/dev/null) \
                               $(sort $(wildcard $(INV_RTL_DIR)/asap7/*.sv))
export VERILOG_INCLUDE_DIRS := $(shell $(FLIST) --kind incdirs 2>/dev/null)
export VERILOG_DEFINES       = -D INV_ASAP7
export SDC_FILE              = $(SYN_DIR)/constraint.sdc

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
# Every macro the RAM tilers can choose, whether or not a point uses it.
MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
          fakeram7_128x64 fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 \
          fakeram7_64x28 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO    = 2 2
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# Synthesis maps against the slow corner, and every timing step after it
# checks setup and hold at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# No adder map, so Yosys keeps its own fast carry structures.
export SYNTH_ARGS     = -noabc
export ADDER_MAP_FILE =

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# Hold is repaired on estimated wires before detailed routing, and the
# routed wires can take picoseconds off. Repair after the clock tree aims
# 10 ps high. Detailed routing of inv_ctrl took up to 15.4 ps off the hold
# slack of macro data pins, so the last repair, on global routes, aims
# 25 ps high to leave the routed hold slack non-negative at the fast corner.
export HOLD_SLACK_MARGIN      = 10
export INV_ROUTE_HOLD_MARGIN  = 25
export PRE_CTS_TCL            = $(SYN_DIR)/repair_limits.tcl
export PRE_GLOBAL_ROUTE_TCL   = $(SYN_DIR)/route_margin.tcl

# Recovery and removal checks are off until the reset tree is buffered.
# The floorplan hook also enlarges the core of a unit that is mostly RAM,
# and puts the pins of a unit with very wide ports on the tracks of
# INV_PIN_TRACK_LAYERS, no closer than INV_PIN_MIN_DISTANCE (um): every
# track of M6 and M7, every other track of M4 and M5.
export INV_PIN_TRACK_LAYERS        ?= M4 M5 M6 M7
export INV_PIN_MIN_DISTANCE        ?= 0.064
export PRE_FLOORPLAN_TCL            = $(SYN_DIR)/floorplan_size.tcl
export PRE_MACRO_PLACE_TCL          = $(SYN_DIR)/reset_untimed.tcl
export PRE_IO_PLACEMENT_TCL         = $(SYN_DIR)/pin_tracks.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(SYN_DIR)/reset_untimed.tcl
export PRE_GLOBAL_PLACE_TCL         = $(SYN_DIR)/reset_untimed.tcl

# The action unit at the minimum point fills a core sized for its cells
# with macro rows. Its clock tree then reached the registers in the pin
# channels over 291 ps to 696 ps at BC, and hold repair on the inputs
# stopped at the buffer cap, so its macros count at the target as well.
#
# Its macro rows also reach the east die edge, and the pins placed along
# them overflowed global routing there, so no pin goes on a stretch of edge
# within 20 um of a macro (pin_tracks.tcl).
#
# Its output registers then sit along the edges that keep their pins, and
# the default clock tree reached some of them over long leaf wires, 197.8 ps
# after the earliest register at BC. Buffers every 40 um and clusters of at
# most 16 sinks within 30 um brought the spread to 134.9 ps.
ifeq ($(DESIGN_NAME):$(INV_POINT),inv_lookup_action:min)
  export INV_MACROS_AT_TARGET     = 1
  export INV_PINS_CLEAR_OF_MACROS = 20
  export CTS_BUF_DISTANCE         = 40
  export CTS_CLUSTER_DIAMETER     = 30
  export CTS_CLUSTER_SIZE         = 16
endif

# The exact banks at the minimum point reached a twentieth of their
# registers 80 ps to 200 ps after the rest, over long unbuffered wires from
# the last branch of the tree to leaf buffers beside the macros. Buffers
# every 40 um, clusters of at most 16 sinks within 30 um and a tree that
# may cross the macros took the BC spread from 265.4 ps to 207.9 ps.
ifeq ($(DESIGN_NAME):$(INV_POINT),inv_exact:min)
  export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -distance_between_buffers 40 \
                    -sink_clustering_max_diameter 30 -sink_clustering_size 16 \
                    -no_obstruction_aware
endif

# The power report of the flow's own metrics had not finished after 35
# minutes in the resizer step of the kick engine slots, whose 24,899 pins
# each get a port buffer, so that unit skips the metrics reports.
ifeq ($(DESIGN_NAME),inv_cuckoo_slots)
  export SKIP_REPORT_METRICS = 1
endif
