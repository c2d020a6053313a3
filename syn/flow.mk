# Settings of the stock OpenROAD flow shared by every unit of syn/units/. A unit's file sets
# DESIGN_NAME (its wrapper in syn/wrap/), AXL_UNIT_F (its file list), optionally AXL_UNIT_PARAMS
# (more NAME=VALUE parameters of the wrapper), then includes this file; a configuration of the
# whole top level (syn/top/) sets DESIGN_NAME = axl_l2c and AXL_UNIT_F = rtl/axl.f. The
# configuration is the Gateway line of cfg.mk unless AXL_CFG names another one. Run the flow
# from the repository root through syn/synth_unit.sh.

AXL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
include $(AXL_ROOT)/cfg.mk
AXL_CFG ?= gateway

# Files of a file list, nested lists expanded, comments and +incdir+ entries dropped; paths in
# the lists are relative to the repository root. Empty without an argument, since the flow
# expands every variable once.
axl_flist = $(if $(1),$(foreach w,$(shell sed -e 's://.*::' $(AXL_ROOT)/$(1)),\
    $(if $(filter %.f,$(w)),$(call axl_flist,$(w)),$(if $(filter -f +incdir+%,$(w)),,\
    $(AXL_ROOT)/$(w)))))

export PLATFORM = asap7
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
# The whole design's list (rtl/axl.f, the top level axl_l2c, no wrapper) brings the package and
# the common cells itself; a unit's list is completed with them and with the unit's wrapper.
ifeq ($(AXL_UNIT_F),rtl/axl.f)
export VERILOG_FILES := $(call axl_flist,rtl/common/asap7/asap7.f) $(call axl_flist,rtl/axl.f)
else
export VERILOG_FILES := $(AXL_ROOT)/rtl/pkg/axl_pkg.sv $(call axl_flist,rtl/common/common.f) \
    $(call axl_flist,rtl/common/asap7/asap7.f) $(call axl_flist,$(AXL_UNIT_F)) \
    $(AXL_ROOT)/syn/wrap/$(DESIGN_NAME).sv
endif
export VERILOG_INCLUDE_DIRS = $(AXL_ROOT)/rtl/include
# The flow adds SYNTHESIS; AXL_ASAP7 maps RAMs over 4,096 bits onto the fakeram macros.
# The clock-gate wrapper instantiates the platform's ICG cell itself (its SE pin carries the scan
# test mode), so the flow's OPENROAD_CLKGATE map, which ties SE low, is not used by the design;
# the define only selects the ICG in that map for any gate the flow inserts on its own.
export VERILOG_DEFINES = -D AXL_ASAP7 -D OPENROAD_CLKGATE
export VERILOG_TOP_PARAMS = $(subst =, ,$(CFG_$(AXL_CFG)) $(AXL_UNIT_PARAMS))
export SDC_FILE = $(AXL_ROOT)/syn/constraints.sdc
# The SDC sets the period through a variable; the mapping target is the core clock.
export ABC_CLOCK_PERIOD_IN_PS = 2000

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Hierarchical optimization (Yosys synth -hieropt): constants and unused outputs propagate across
# the module boundaries that the hierarchy keeps, as they would in a flat run (a field that a
# requester drives constant, a response field that a requester never reads).
export SYNTH_OPT_HIER = 1
export ADDER_MAP_FILE =

# Slow corner for mapping and setup; the fast corner for hold.
export CORNER = WC
export CORNERS = WC BC

# The macros of rtl/common/asap7/axl_ram_1p_asap7.sv and axl_ram_2p_asap7.sv (one Liberty view
# each, used at both corners).
AXL_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 \
    fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(AXL_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(AXL_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
