# Port front end 0: burst split, reorder buffer, write data buffer, exclusive monitor,
# scratchpad window.
export DESIGN_NAME = axl_syn_port_fe
AXL_UNIT_F = rtl/fe/fe.f
AXL_UNIT_PARAMS = PortIdx=0
# Top-level interface ports (syn/constraints.sdc, "Ports"): the AXI4 subordinate channels; the
# request, response and register ports face the crossbar and the register block.
export AXL_SOC_PORTS = aw_* w_* b_* ar_* r_*
# The other side of the combinational paths through the crossbar (xbar.mk): 70% outside these
# ports.
export AXL_PORT_SHARES = req_valid_o=0.7 req_o*=0.7 req_ready_i=0.7 rsp_ready_o=0.7
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk
