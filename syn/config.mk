GW_BUILD ?= small
GW_UNIT  ?= gw_top

export PLATFORM         = asap7
export DESIGN_NAME      = $(GW_UNIT)
export DESIGN_NICKNAME  = gw_$(GW_BUILD)

export VERILOG_FILES    = $(shell sed -n 's#^\$${GW_ROOT}#$(GW_ROOT)#p' $(GW_ROOT)/rtl/gw_$(GW_BUILD).f)
export VERILOG_INCLUDE_DIRS = $(GW_ROOT)/rtl/cfg/$(GW_BUILD)
export VERILOG_DEFINES  = -DSYNTHESIS
export SDC_FILE         = $(GW_ROOT)/syn/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export ADDER_MAP_FILE   :=

# The full build is synthesized unit by unit (syn/rules.mk), each unit flat in
# its own run and gw_top with the units as empty boxes. Whole, it needs more
# than 7 GB in yosys and hands a million gates to abc. The area script of abc,
# the lighter of the two, keeps the unit runs short.
export SYNTH_BLACKBOXES = $(GW_BLACKBOXES)
ifeq ($(GW_BUILD),full)
export ABC_AREA = 1
endif

# The small build as a whole keeps its units as modules, so that its timing
# can be reported per unit. Layout runs of single units stay flat.
ifeq ($(GW_UNIT)-$(GW_BUILD),gw_top-small)
export SYNTH_HIERARCHICAL = 1
endif

# Every array stays in flops. Each needs more read or write ports than a
# fakeram macro has, so the size check of the RAM wrapper is lifted.
export SYNTH_MEMORY_MAX_BITS = 1000000

# corners
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macros, none in this design
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.55

# Repair with some margin, so that extraction after detailed route does not
# leave paths at a few picoseconds of negative slack.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 10
