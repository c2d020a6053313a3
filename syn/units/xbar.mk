# Request crossbar: bank hash, QoS weighted round-robin arbiters, response routing.
export DESIGN_NAME = axl_syn_xbar
AXL_UNIT_F = rtl/xbar/xbar.f
# Every port faces another unit of the block (syn/constraints.sdc, "Ports").
export AXL_SOC_PORTS = none
# Combinational paths through the crossbar (ready from the request's valid and bank hash, the
# bank response's ready from its valid, payload and the requester's ready): 30% outside each of
# their ports, 70% on the other side in port_fe.mk, maint.mk, pf.mk and bank.mk
# (syn/constraints.sdc, "Ports").
export AXL_PORT_SHARES = req_valid_i*=0.3 req_i*=0.3 req_ready_o*=0.3 bank_rsp_valid_i*=0.3 \
    bank_rsp_i*=0.3 rsp_ready_i*=0.3 bank_rsp_ready_o*=0.3
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk
