+incdir+rtl/include
+define+LMF_FAULT_INJECT
rtl/common/lmf_res127.v
rtl/common/lmf_modadd.v
rtl/common/lmf_modsub.v
dv/unit/modadd/tb_modadd.sv
