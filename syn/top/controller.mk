# Whole top level axl_l2c in the Controller configuration (the CFG_controller line of cfg.mk).
# Hierarchy is kept down to the platform's minimum module size (SYNTH_MINIMUM_KEEP_SIZE), so
# that every unit instance stays a module of the netlist for the per-unit table of
# syn/synth_unit.sh.
export DESIGN_NAME = axl_l2c
export DESIGN_NICKNAME = axl_l2c_controller
AXL_CFG := controller
AXL_UNIT_F = rtl/axl.f
export SYNTH_HIERARCHICAL = 1
# Macro paths reported on their own by syn/sta.tcl (label:from:to): from the macros' read data,
# and from any register into the macros' inputs.
export AXL_STA_PATHS = macro_rd:macros:- macro_wr:regs:macros
# Every port of the top level is a top-level interface port (syn/constraints.sdc, "Ports").
export AXL_SOC_PORTS = all
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk
