+incdir+rtl/include
rtl/common/lmf_res127.v
rtl/common/lmf_res_check.v
dv/unit/res127/tb_res127.sv
