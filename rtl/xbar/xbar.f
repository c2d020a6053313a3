// Request crossbar. Needs rtl/pkg/axl_pkg.sv, +incdir+rtl/include and rtl/common/common.f.
rtl/xbar/axl_xbar_pkg.sv
rtl/xbar/axl_xbar_voq.sv
rtl/xbar/axl_xbar_stage.sv
rtl/xbar/axl_xbar.sv
