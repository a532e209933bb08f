+incdir+rtl/include
+incdir+dv/upset
rtl/common/lmf_res127.v
rtl/common/lmf_modadd.v
rtl/common/lmf_modsub.v
dv/unit/modadd/tb_modadd.sv
