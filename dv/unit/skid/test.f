+incdir+rtl/include
rtl/common/lmf_skid.v
dv/unit/skid/tb_skid.sv
