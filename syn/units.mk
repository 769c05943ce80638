# The flow config and the lint of the layout tops share these file lists
LST_RTL := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../rtl)

# The macro simulation models stay out of synthesis, where the Liberty
# views stand in for them, and go into lint only
LST_FILES  := $(shell grep -Ev '^\s*(#|$$)' $(LST_RTL)/lst.f)
LST_COMMON := $(filter pkg/% common/%,$(LST_FILES))
LST_MACRO_MODELS := $(filter macro/%,$(LST_FILES))

LST_UNIT_FILES_align          = engine/lst_shifter.sv engine/lst_align.sv
LST_UNIT_FILES_coinc          = engine/lst_coinc.sv
LST_UNIT_FILES_pse            = engine/lst_pse.sv
LST_UNIT_FILES_expand         = engine/lst_expand_plan.sv engine/lst_expand_hits.sv \
                                engine/lst_expand_trip.sv engine/lst_expand.sv
LST_UNIT_FILES_expand_par     = engine/lst_expand_par.sv
LST_UNIT_FILES_project_search = engine/lst_project_search.sv
LST_UNIT_FILES_project_way    = engine/lst_project_search.sv engine/lst_project_way.sv
LST_UNIT_FILES_project        = engine/lst_project_search.sv engine/lst_project_way.sv \
                                engine/lst_project.sv
LST_UNIT_FILES_store          = store/lst_store_fill.sv store/lst_store_copy.sv \
                                store/lst_store_seed.sv store/lst_store_reader.sv store/lst_store.sv

# Units that place the layer search as a macro
LST_SEARCH_USERS = project_way project

# Flops that stand in for the engine table register and the store bitmaps
LST_LAYOUT_FILES = lst_layout_reg.sv lst_layout_tables.sv
