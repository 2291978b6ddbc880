# OpenROAD flow configuration of bvr_top on ASAP7

BVR_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

export PLATFORM    = asap7
export DESIGN_NAME = bvr_top
export DESIGN_NICKNAME = bvr_top

export VERILOG_FILES = $(addprefix $(BVR_ROOT)/,$(shell grep -E '^[^+#].*\.sv$$' $(BVR_ROOT)/rtl/bvr.f))
export VERILOG_INCLUDE_DIRS = $(BVR_ROOT)/rtl
export SDC_FILE = $(BVR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# An empty adder map keeps the generic adders, so abc maps them with the rest of the logic
export ADDER_MAP_FILE =

# Slow corner for synthesis, both corners for timing after placement
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
