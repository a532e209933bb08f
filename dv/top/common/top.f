// Icarus reads a nested file list relative to the file that names it, Verilator relative to the
// working directory, so the design's list is named from the repository root through PWD.
+incdir+rtl/include
+incdir+dv/upset
+incdir+dv/top/common
-f ${PWD}/rtl/lmf.f
rtl/common/macros/fakeram7_128x64.v
rtl/common/macros/fakeram7_2048x39.v
rtl/common/macros/fakeram7_256x256.v
rtl/common/macros/fakeram7_256x32.v
rtl/common/macros/fakeram7_64x256.v
rtl/common/macros/fakeram7_64x28.v
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/macros/fakeregfile_64x64.v
dv/bfm/lmf_axil_host_bfm.sv
dv/bfm/lmf_axi_mem_model.sv
dv/bfm/lmf_axi_key_model.sv
dv/top/common/lmf_top_upset.sv
dv/top/common/lmf_top_harness.sv
