+incdir+rtl/include
rtl/common/macros/fakeram7_2048x39.v
rtl/common/macros/fakeram7_256x256.v
rtl/common/macros/fakeram7_64x256.v
rtl/common/macros/fakeram7_128x64.v
rtl/common/macros/fakeram7_256x32.v
rtl/common/macros/fakeram7_64x28.v
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/lmf_ram_sp.v
rtl/common/lmf_ram_1r1w.v
dv/unit/ram/tb_ram.sv
