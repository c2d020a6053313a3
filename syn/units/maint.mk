# Maintenance engine: four-command queue, range, set/way, partition and whole-cache walks.
export DESIGN_NAME = axl_syn_maint
AXL_UNIT_F = rtl/maint/maint.f
# Every port faces another unit of the block (syn/constraints.sdc, "Ports").
export AXL_SOC_PORTS = none
# The other side of the combinational paths through the crossbar (xbar.mk): 70% outside these
# ports.
export AXL_PORT_SHARES = req_valid_o=0.7 req_o*=0.7 req_ready_i=0.7 rsp_ready_o=0.7
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk
