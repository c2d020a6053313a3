// Sources and options of the axl_fifo proofs, by their names in the SymbiYosys work folder
// (the [files] section of axl_fifo.sby copies them there).
-D FORMAL
-D AXL_ASSERT_OFF
-I .
axl_pkg.sv
axl_fifo.sv
axl_cg_reg.sv
axl_fifo_prop.sv
--top axl_fifo_prop
