+incdir+rtl/include
+incdir+dv/upset
rtl/common/lmf_res127.v
rtl/common/lmf_modmul_lane.v
dv/unit/modmul/tb_modmul.sv
