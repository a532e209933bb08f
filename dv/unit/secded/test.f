+incdir+rtl/include
rtl/common/lmf_secded_enc.v
rtl/common/lmf_secded_dec.v
dv/unit/secded/tb_secded.sv
