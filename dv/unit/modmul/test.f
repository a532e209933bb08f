+incdir+rtl/include
+define+LMF_FAULT_INJECT
rtl/common/lmf_res127.v
rtl/common/lmf_modmul_lane.v
dv/unit/modmul/tb_modmul.sv
