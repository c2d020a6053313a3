# Register block: APB4 on pclk_i, clock-domain crossing, register file, error log.
export DESIGN_NAME = axl_syn_regs
AXL_UNIT_F = rtl/regs/regs.f
# Top-level interface ports (syn/constraints.sdc, "Ports"): the interrupts; the APB ports are
# top-level ports by name in the SDC; the register values, error, injection, event, maintenance
# and idle ports face other units.
export AXL_SOC_PORTS = irq_*
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk
