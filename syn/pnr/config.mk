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
# Units of make pnr with SRAM macros on Controller.
AXL_PNR_MACRO_UNITS = mem_mgr

# Floorplan: the core sized from the synthesized area. Placement density: the platform's
# default plus the flow's lower-bound margin, which spreads a small block enough to route.
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON ?= 0.10

# Units whose ports outnumber what the edges of a 40% core hold: a unit laid out alone has
# every internal bus as pins (the register values csr_i, the crossbar's request and response
# records), and the flow's pin placer puts at most one pin per two tracks of M4 (left and
# right edges) and M5 (top and bottom), about one per 0.1 um of perimeter. maint, at 40%, has
# 1,744 pins on a 147 um perimeter, room for 1,472 (the pin placer stops, PPL-0024). The core
# of these units is sized for about 0.16 um of perimeter per pin (one pin per three tracks,
# leaving tracks between the pins for the router): maint 1,744 pins, pf 1,672, xbar 6,732
# (mem_mgr 1,506 and regs 685 fit their cores below; the port bits of each wrapper, counted
# with Yosys read_slang and portlist).
ifeq ($(AXL_PNR_UNIT),maint)
export CORE_UTILIZATION = 12
endif
ifeq ($(AXL_PNR_UNIT),pf)
export CORE_UTILIZATION = 16
endif
ifeq ($(AXL_PNR_UNIT),xbar)
export CORE_UTILIZATION = 5
endif

# Blocks with macros (mem_mgr: 13 fakeregfile_32x46): each macro, 6.1 by 16.8 um, has its 150
# signal pins on M4 along one short edge at a 96 nm pitch, each reached from outside the macro
# only (M1 to M4 are blocked over it), so every pin needs its own escape in the halo. With a
# 2 um halo and 40% utilization the detailed router of the first mem_mgr run had not finished
# its first pass after 55 minutes. A core twice as large and a 5 um halo give the pin edges
# room (doc/synthesis.rst, "Layout").
ifneq ($(filter $(AXL_PNR_UNIT),$(AXL_PNR_MACRO_UNITS)),)
export CORE_UTILIZATION = 20
export MACRO_PLACE_HALO = 5 5
endif

# The platform's fake macros have an abstract (LEF, Liberty) and no layout: the final GDS merge
# leaves them empty, which the platform allows for fakeram.* only; fakeregfile.* is added.
export GDS_ALLOW_EMPTY = fakeram.*|fakeregfile.*

# The platform's grid leaves the fakeram macros' M4 power pins unconnected (syn/pnr/pdn.tcl).
export PDN_TCL = $(AXL_ROOT)/syn/pnr/pdn.tcl

# The macros need 50 ps of hold on their inputs; hold that meets with no margin after global
# routing turned negative after detailed routing in a macro block. Repair with 20 ps to spare.
export HOLD_SLACK_MARGIN ?= 20
# The crossbar has no macro, and its 5% core spreads the clock tree: with 20 ps to spare its
# hold repair reached the flow's buffer limit (RSZ-0060) with -20.3 ps left on the request
# stage's inputs. Repaired to the flops' own hold, with no margin.
ifeq ($(AXL_PNR_UNIT),xbar)
export HOLD_SLACK_MARGIN = 0
endif
