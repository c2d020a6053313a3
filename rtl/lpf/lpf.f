// List prefetcher. Needs rtl/pkg/axl_pkg.sv, +incdir+rtl/include and rtl/common/common.f.
rtl/lpf/axl_lpf_pkg.sv
rtl/lpf/axl_lpf_evt.sv
rtl/lpf/axl_lpf_rdbuf.sv
rtl/lpf/axl_lpf_wrbuf.sv
rtl/lpf/axl_lpf_engine.sv
rtl/lpf/axl_lpf.sv
