GW_BUILD ?= small

export PLATFORM         = asap7
export DESIGN_NAME      = gw_top
export DESIGN_NICKNAME  = gw_$(GW_BUILD)

export VERILOG_FILES    = $(shell sed -n 's#^\$${GW_ROOT}#$(GW_ROOT)#p' $(GW_ROOT)/rtl/gw_$(GW_BUILD).f)
export VERILOG_INCLUDE_DIRS = $(GW_ROOT)/rtl/cfg/$(GW_BUILD)
export VERILOG_DEFINES  = -DSYNTHESIS
export SDC_FILE         = $(GW_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export ADDER_MAP_FILE   :=

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.55
