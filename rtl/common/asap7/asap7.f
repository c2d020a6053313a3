rtl/common/asap7/axl_fakeram_model.sv
rtl/common/asap7/axl_fakeregfile_model.sv
rtl/common/asap7/axl_ram_1p_asap7.sv
rtl/common/asap7/axl_ram_2p_asap7.sv
rtl/common/asap7/fakeram7_2048x39.sv
rtl/common/asap7/fakeram7_256x256.sv
rtl/common/asap7/fakeram7_256x32.sv
rtl/common/asap7/fakeram7_256x34.sv
rtl/common/asap7/fakeram7_64x256.sv
rtl/common/asap7/fakeregfile_128x64.sv
rtl/common/asap7/fakeregfile_32x46.sv
rtl/common/asap7/fakeregfile_64x64.sv
rtl/common/asap7/ICGx1_ASAP7_75t_R.sv
