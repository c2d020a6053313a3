rtl/bank/axl_bank_pkg.sv
-f rtl/repl/repl.f
-f rtl/mshr/mshr.f
-f rtl/wbuf/wbuf.f
-f rtl/ecc/ecc.f
-f rtl/amo/amo.f
rtl/bank/axl_bank_tag.sv
rtl/bank/axl_bank_wmb.sv
rtl/bank/axl_bank_data.sv
rtl/bank/axl_bank_front.sv
rtl/bank/axl_bank_wait.sv
rtl/bank/axl_bank_wds.sv
rtl/bank/axl_bank_excl.sv
rtl/bank/axl_bank_pmu.sv
rtl/bank/axl_bank_evt.sv
rtl/bank/axl_bank_s5.sv
rtl/bank/axl_bank_ctl.sv
rtl/bank/axl_bank.sv
