# Layout of one unit of the Controller configuration with the stock OpenROAD flow on ASAP7:
# the flow configuration of every unit of make pnr (syn/pnr/pnr.mk). AXL_PNR_UNIT (from the
# environment) names the unit: its synthesis settings are those of syn/units/<unit>.mk and
# syn/flow.mk (wrapper, file list, slang front end, -noabc, macros, corners), here with the
# Controller line of cfg.mk; the timing constraints are syn/constraints.sdc, the one SDC of
# synthesis and layout. This file adds the floorplan, the power grid and the repair margins.

ifeq ($(AXL_PNR_UNIT),)
$(error AXL_PNR_UNIT names no unit of syn/units/)
endif
AXL_CFG := controller
include $(dir $(lastword $(MAKEFILE_LIST)))../units/$(AXL_PNR_UNIT).mk
export DESIGN_NICKNAME = $(AXL_PNR_UNIT)_controller

# Floorplan: the core sized from the synthesized area. Placement density: the platform's
# default plus the flow's lower-bound margin, which spreads a small block enough to route.
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON ?= 0.10

# The platform's grid leaves the fakeram macros' M4 power pins unconnected (syn/pnr/pdn.tcl).
export PDN_TCL = $(AXL_ROOT)/syn/pnr/pdn.tcl

# The macros need 50 ps of hold on their inputs; hold that meets with no margin after global
# routing turned negative after detailed routing in a macro block. Repair with 20 ps to spare.
export HOLD_SLACK_MARGIN ?= 20
