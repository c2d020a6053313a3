# Memory-side manager 0 (banks 0 and 1 on Gateway): downstream IDs, refill and write-back
# ordering, fill assembly, error mapping.
export DESIGN_NAME = axl_syn_mem_mgr
AXL_UNIT_F = rtl/mem/mem.f
AXL_UNIT_PARAMS = MemIdx=0
# Top-level interface ports (syn/constraints.sdc, "Ports"): the AXI4 manager channels; the
# refill, fill, write-back and register ports face other units.
export AXL_SOC_PORTS = aw_* w_* b_* ar_* r_*
# Combinational paths through the manager (each ready from its valid): 30% outside their ports,
# 70% on the bank's side (bank.mk).
export AXL_PORT_SHARES = wb_valid_i*=0.3 wb_ready_o*=0.3 refill_valid_i*=0.3 refill_ready_o*=0.3
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk
