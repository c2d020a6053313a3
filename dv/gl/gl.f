// Gate-level testbench file list (make gatesim, Verilator): the package, the behavioural
// models of the ASAP7 macros, the testbench's interfaces, checkers and package without the
// bank monitors (the netlist has no banks by RTL name), the checker bind of the netlist and
// the gate-level testbench top. The netlist and the platform's cell models are added by the
// make rule. Paths are relative to the repository root.
+incdir+rtl/include
rtl/pkg/axl_pkg.sv
rtl/common/asap7/axl_fakeram_model.sv
rtl/common/asap7/axl_fakeregfile_model.sv
rtl/common/asap7/fakeram7_2048x39.sv
rtl/common/asap7/fakeram7_256x256.sv
rtl/common/asap7/fakeram7_256x32.sv
rtl/common/asap7/fakeram7_256x34.sv
rtl/common/asap7/fakeram7_64x256.sv
rtl/common/asap7/fakeregfile_128x64.sv
rtl/common/asap7/fakeregfile_32x46.sv
rtl/common/asap7/fakeregfile_64x64.sv
+incdir+dv/agents
+incdir+dv/model
+incdir+dv/env
+incdir+dv/tests
dv/agents/axl_axi_if.sv
dv/agents/axl_axi_dram_if.sv
dv/agents/axl_apb_if.sv
dv/tb/axl_tb_ctrl_if.sv
dv/checkers/axl_axi_checker.sv
dv/checkers/axl_apb_checker.sv
dv/checkers/axl_l2c_checkers.sv
dv/gl/axl_gl_bind.sv
dv/tb/axl_tb_pkg.sv
dv/gl/axl_gl_tb_top.sv
