+incdir+rtl/include
+define+BXM_RAM_MACROS
rtl/common/bxm_ram_sp.v
rtl/common/bxm_ram_tp.v
dv/macro/bxm_macro_sp.v
dv/macro/bxm_macro_tp.v
dv/macro/fakeram7_2048x39.v
dv/macro/fakeram7_256x256.v
dv/macro/fakeram7_64x256.v
dv/macro/fakeram7_256x34.v
dv/macro/fakeram7_256x32.v
dv/macro/fakeram7_128x64.v
dv/macro/fakeram7_64x28.v
dv/macro/fakeram7_64x25.v
dv/macro/fakeram7_64x21.v
dv/macro/fakeregfile_128x64.v
dv/macro/fakeregfile_64x64.v
dv/macro/fakeregfile_32x46.v
dv/unit/ram/tb_ram.sv
