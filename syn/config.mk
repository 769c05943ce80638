LST_SYN := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
LST_RTL := $(abspath $(LST_SYN)/../rtl)

# top is the full-size lst_top, a unit name picks its layout wrapper
LST_UNIT ?= top

# DESIGN
# The macro simulation models stay out, the Liberty views stand in for them.
LST_FILES := $(filter-out macro/%,$(shell grep -Ev '^\s*(#|$$)' $(LST_RTL)/lst.f))
LST_COMMON := $(filter pkg/% common/%,$(LST_FILES))

LST_UNIT_FILES_align   = engine/lst_shifter.sv engine/lst_align.sv
LST_UNIT_FILES_coinc   = engine/lst_coinc.sv
LST_UNIT_FILES_pse     = engine/lst_pse.sv
LST_UNIT_FILES_expand  = engine/lst_expand_plan.sv engine/lst_expand_hits.sv \
                         engine/lst_expand_trip.sv engine/lst_expand.sv
LST_UNIT_FILES_project = engine/lst_project.sv
LST_UNIT_FILES_store   = store/lst_store_reader.sv store/lst_store.sv

export PLATFORM = asap7

ifeq ($(LST_UNIT),top)
export DESIGN_NAME   = lst_top
export VERILOG_FILES = $(addprefix $(LST_RTL)/,$(LST_FILES))

# The top keeps one level of hierarchy per unit for the per-unit report.
# SYNTH_MINIMUM_KEEP_SIZE is set past any unit so that only these are kept.
export LST_SYNTH_UNITS         = ingest store evseq engine align coinc pse expand project \
                                 fit dedup egress csr
export SYNTH_CANONICALIZE_TCL  = $(LST_SYN)/keep_units.tcl
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 100000000
else
export DESIGN_NAME   = lst_$(LST_UNIT)_layout
export VERILOG_FILES = $(addprefix $(LST_RTL)/,$(LST_COMMON) $(LST_UNIT_FILES_$(LST_UNIT))) \
                       $(LST_SYN)/lst_layout_reg.sv $(LST_SYN)/$(DESIGN_NAME).sv
endif

export SDC_FILE = $(LST_SYN)/lst.sdc

# MACROS
LST_MACROS = fakeram7_128x64 fakeram7_64x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(LST_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(LST_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macros come with one Liberty view, which serves both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SYNTHESIS
# The flow maps with its own ABC call after synth, so the generic pass is
# skipped. The platform adder map is left empty because it places HAxp5
# cells, which the platform marks as don't-use, and single-drive full adders.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# FLOORPLAN AND PLACEMENT
# Units with wide table ports get a larger outline to give their pins room
LST_UTILIZATION_coinc   = 30
LST_UTILIZATION_expand  = 30
LST_UTILIZATION_project = 30
export CORE_UTILIZATION ?= $(or $(LST_UTILIZATION_$(LST_UNIT)),40)
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2
