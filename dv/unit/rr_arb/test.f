+incdir+rtl/include
rtl/common/lmf_rr_arb.v
dv/unit/rr_arb/tb_rr_arb.sv
