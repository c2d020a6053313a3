rtl/fe/axl_fe_pkg.sv
rtl/fe/axl_fe_spm_map.sv
rtl/fe/axl_fe_rd_split.sv
rtl/fe/axl_fe_rob_byp.sv
rtl/fe/axl_fe_rob_rgen.sv
rtl/fe/axl_fe_rob.sv
rtl/fe/axl_fe_aw_dec.sv
rtl/fe/axl_fe_wr_req_queue.sv
rtl/fe/axl_fe_wr_asm.sv
rtl/fe/axl_fe_wr_resp.sv
rtl/fe/axl_fe_excl.sv
rtl/fe/axl_fe_req_mux.sv
rtl/fe/axl_port_fe.sv
