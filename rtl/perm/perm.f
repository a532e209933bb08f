// top: lmf_perm_top
+incdir+rtl/include
+incdir+rtl/perm
rtl/common/lmf_res127.v
rtl/common/lmf_word_fetch.v
rtl/common/lmf_modsub.v
rtl/common/lmf_fifo.v
rtl/common/lmf_ram_1r1w.v
rtl/perm/lmf_perm_ctrl.v
rtl/perm/lmf_perm_xlt.v
rtl/perm/lmf_perm_gen.v
rtl/perm/lmf_perm_stage.v
rtl/perm/lmf_perm_net.v
rtl/perm/lmf_perm_rot.v
rtl/perm/lmf_perm_comb.v
rtl/perm/lmf_perm_wbuf.v
rtl/perm/lmf_perm_top.v
