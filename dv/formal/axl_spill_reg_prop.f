// Sources and options of the axl_spill_reg proofs, by their names in the SymbiYosys work folder
// (the [files] section of axl_spill_reg.sby copies them there).
-D FORMAL
-D AXL_ASSERT_OFF
-I .
axl_pkg.sv
axl_spill_reg.sv
axl_cg_reg.sv
axl_spill_reg_prop.sv
--top axl_spill_reg_prop
