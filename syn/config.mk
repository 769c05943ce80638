LST_SYN := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# top is the full-size lst_top, top_minimal its minimal build, and a unit
# name picks its layout wrapper
LST_UNIT ?= top

# DESIGN
include $(LST_SYN)/units.mk

export PLATFORM = asap7

# top_minimal is the same top at CFG_MINIMAL through a wrapper, and
# top_netlist and top_netlist_full the flat netlists of the gate-level test
# at CFG_NETLIST and CFG_NETLIST_FULL.
LST_FULL_FILES = $(addprefix $(LST_RTL)/,$(filter-out $(LST_MACRO_MODELS),$(LST_FILES)))

ifneq ($(filter top_netlist top_netlist_full,$(LST_UNIT)),)
export DESIGN_NAME   = lst_top_netlist
export VERILOG_FILES = $(LST_FULL_FILES) $(LST_SYN)/lst_top_netlist.sv
ifeq ($(LST_UNIT),top_netlist_full)
export VERILOG_TOP_PARAMS = CFG lst_pkg::CFG_NETLIST_FULL
endif
else ifneq ($(filter top top_minimal,$(LST_UNIT)),)
ifeq ($(LST_UNIT),top)
export DESIGN_NAME   = lst_top
export VERILOG_FILES = $(LST_FULL_FILES)
else
export DESIGN_NAME   = lst_top_minimal
export VERILOG_FILES = $(LST_FULL_FILES) $(LST_SYN)/lst_top_minimal.sv
endif

# The top keeps one level of hierarchy per unit for the per-unit report.
# SYNTH_MINIMUM_KEEP_SIZE is set past any unit so that only these are kept.
export LST_SYNTH_UNITS         = ingest store evseq engine align coinc pse expand expand_par project \
                                 fit dedup egress csr
export SYNTH_CANONICALIZE_TCL  = $(LST_SYN)/keep_units.tcl
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 100000000
else
export DESIGN_NAME   = lst_$(LST_UNIT)_layout
export VERILOG_FILES = $(addprefix $(LST_RTL)/,$(LST_COMMON) $(LST_UNIT_FILES_$(LST_UNIT))) \
                       $(addprefix $(LST_SYN)/,$(LST_LAYOUT_FILES) $(DESIGN_NAME).sv)
endif

export SDC_FILE = $(LST_SYN)/lst.sdc

# The flow takes a period for ABC from the text of the SDC, where it would
# find the expression and not a number. Its ABC scripts set no delay
# target, so none is passed.
export ABC_CLOCK_PERIOD_IN_PS =

# MACROS
LST_MACROS = fakeram7_128x64 fakeram7_64x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(LST_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(LST_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# LAYER SEARCH MACRO
# The layer search is laid out on its own and placed as a macro by the
# projection way and lst_project. Its power grid and routing stop at M5,
# as in the platform's block grid, so that the M6 stripes of the unit
# above can cross it.
ifeq ($(LST_UNIT),project_search)
export PDN_TCL           = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# A unit that places the search reads the views that syn/Makefile.inc
# copies to LST_ABSTRACT. The Liberty views go to the corner lists only and
# not to ADDITIONAL_LIBS, because the flow hands every cell of those to
# yosys-slang as a black box, which fails on the search's type parameters.
ifneq ($(filter $(LST_UNIT),$(LST_SEARCH_USERS)),)
ifeq ($(LST_ABSTRACT),)
$(error LST_ABSTRACT must name the folder of the layer search's views)
endif
LST_SEARCH                     = $(LST_ABSTRACT)/lst_project_search_layout
export SYNTH_CANONICALIZE_TCL  = $(LST_SYN)/search_macro.tcl
export PDN_TCL                 = $(LST_SYN)/pdn_search.tcl
export LST_SEARCH_LIB          = $(LST_SEARCH)_WC.lib
export ADDITIONAL_LEFS        += $(LST_SEARCH).lef
export ADDITIONAL_GDS          = $(wildcard $(LST_SEARCH).gds)
LST_WC_BLOCK_LIBS              = $(LST_SEARCH)_WC.lib
LST_BC_BLOCK_LIBS              = $(LST_SEARCH)_BC.lib
endif

# CORNERS
# The RAM macros come with one Liberty view, which serves both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(LST_WC_BLOCK_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(LST_BC_BLOCK_LIBS)

# SYNTHESIS
# The flow maps with its own ABC call after synth, so the generic pass is
# skipped. The platform adder map is left empty because it places HAxp5
# cells, which the platform marks as don't-use, and single-drive full adders.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# FLOORPLAN AND PLACEMENT
# Units that decode the wide tables get a larger outline for their wiring
LST_UTILIZATION_coinc       = 30
LST_UTILIZATION_expand      = 30
LST_UTILIZATION_project_way = 30
LST_UTILIZATION_project     = 30
export CORE_UTILIZATION ?= $(or $(LST_UTILIZATION_$(LST_UNIT)),40)
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# CLOCK TREE
# The tree is built across the macros, because routing its branches around
# them put the sinks in the channels between macros up to 30 ps later than
# the rest at WC. Detailed placement then moves the few clock buffers that
# land on a macro. The clock pin is placed before the other pins.
export CTS_ARGS             = -sink_clustering_enable -repair_clock_nets -no_obstruction_aware
export PRE_IO_PLACEMENT_TCL = $(LST_SYN)/clock_pin.tcl

# HOLD REPAIR
# The store's register-file write ports missed hold at BC by a few ps after
# routing, so its repair aims past zero. The value is in ps.
LST_HOLD_MARGIN_store = 20
ifneq ($(LST_HOLD_MARGIN_$(LST_UNIT)),)
export HOLD_SLACK_MARGIN = $(LST_HOLD_MARGIN_$(LST_UNIT))
endif
