+incdir+rtl/include
+incdir+rtl/perm
+incdir+dv/upset
rtl/common/lmf_res127.v
rtl/common/lmf_word_fetch.v
rtl/common/lmf_modsub.v
rtl/common/lmf_fifo.v
rtl/common/lmf_ram_1r1w.v
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/perm/lmf_perm_ctrl.v
rtl/perm/lmf_perm_xlt.v
rtl/perm/lmf_perm_gen.v
rtl/perm/lmf_perm_stage.v
rtl/perm/lmf_perm_net.v
rtl/perm/lmf_perm_rot.v
rtl/perm/lmf_perm_comb.v
rtl/perm/lmf_perm_wbuf.v
rtl/perm/lmf_perm_top.v
dv/unit/perm/perm_bench.sv
dv/unit/perm/tb_perm.sv
