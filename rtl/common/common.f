rtl/common/axl_cdc_handshake.sv
rtl/common/axl_clk_gate.sv
rtl/common/axl_cg_reg.sv
rtl/common/axl_fifo.sv
rtl/common/axl_fifo_ram.sv
rtl/common/axl_lzc.sv
rtl/common/axl_onehot_enc.sv
rtl/common/axl_prio_enc.sv
rtl/common/axl_ram_1p.sv
rtl/common/axl_ram_2p.sv
rtl/common/axl_ram_2p_be.sv
rtl/common/axl_rr_arb.sv
rtl/common/axl_rst_sync.sv
rtl/common/axl_secded_dec.sv
rtl/common/axl_secded_enc.sv
rtl/common/axl_spill_reg.sv
rtl/common/axl_sync.sv
rtl/common/axl_qos_wrr_arb.sv
