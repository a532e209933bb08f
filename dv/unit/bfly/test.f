+incdir+rtl/include
+incdir+dv/upset
rtl/common/lmf_res127.v
rtl/common/lmf_modadd.v
rtl/common/lmf_modsub.v
rtl/common/lmf_modmul_lane.v
rtl/common/lmf_bfly_r2.v
rtl/common/lmf_bfly_r4.v
dv/unit/bfly/tb_bfly.sv
