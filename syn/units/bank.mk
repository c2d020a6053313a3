# Cache bank 0: pipeline, tag and data arrays on fakeram macros, MSHR file, replacement,
# write-back and write merge buffers, atomic unit, scrubber.
export DESIGN_NAME = axl_syn_bank
AXL_UNIT_F = rtl/bank/bank.f
AXL_UNIT_PARAMS = BankIdx=0
# Pipeline stages reported on their own by syn/sta.tcl (label:from:to): S3 from the tag words,
# S3 into the S4 decision register, S6 from the atomic unit's operand registers, the S4 tag
# write into the tag write register, and the tag macros' write data.
export AXL_STA_PATHS = s3_tag:u_bank.u_tag.s3_word_q*/CLK:- s3_dec:regs:u_bank.s4_dec_q*/D \
    s6_amo:u_bank.u_amo.s6_*/CLK:- s4_tag_wr:regs:u_bank.u_tag.wr_word_q*/D \
    tag_wd:regs:u_bank.u_tag.u_ram*u_macro/wd_in*
# Every port faces another unit of the block (syn/constraints.sdc, "Ports").
export AXL_SOC_PORTS = none
# The other side of the combinational paths through the crossbar and the memory-side manager
# (xbar.mk, mem_mgr.mk): 70% outside these ports.
export AXL_PORT_SHARES = rsp_valid_o=0.7 rsp_o*=0.7 rsp_ready_i=0.7 wb_valid_o=0.7 wb_ready_i=0.7 \
    refill_valid_o=0.7 refill_ready_i=0.7
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk
