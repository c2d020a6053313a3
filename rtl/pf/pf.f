// Stream prefetcher. Needs rtl/pkg/axl_pkg.sv, +incdir+rtl/include and rtl/common/common.f.
rtl/pf/axl_pf_pkg.sv
rtl/pf/axl_pf_age.sv
rtl/pf/axl_pf_evt.sv
rtl/pf/axl_pf_depth.sv
rtl/pf/axl_pf_train.sv
rtl/pf/axl_pf_issue.sv
rtl/pf/axl_pf.sv
