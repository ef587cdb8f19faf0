# OpenROAD flow design configuration for one unit alone on ASAP7 (make synth). Every setting is
# that of syn/config.mk (sources, macros, corners, hierarchical mapping) except the top module,
# its parameters and the constraints, which are syn/unit_constraints.sdc for every unit.
# Set by syn/syn.mk: OMR_UNIT (name in syn/units.txt), OMR_UNIT_TOP (module), OMR_UNIT_PARAMS
# (NAME VALUE pairs) and OMR_CONFIG (0 enclosure-100g, 1 boot-25g).

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NAME        = $(OMR_UNIT_TOP)
export DESIGN_NICKNAME    = omr_$(OMR_UNIT)_cfg$(OMR_CONFIG)
export VERILOG_TOP_PARAMS = $(OMR_UNIT_PARAMS)
export SDC_FILE           = $(OMR_SYN_DIR)/unit_constraints.sdc
