+incdir+rtl/include
rtl/common/macros/fakeram7_2048x39.v
rtl/common/lmf_secded_enc.v
rtl/common/lmf_secded_dec.v
rtl/common/lmf_res127.v
rtl/common/lmf_res_check.v
rtl/common/lmf_rr_arb.v
rtl/common/lmf_ram_sp.v
rtl/spm/lmf_spm_slice.v
rtl/spm/lmf_spm_lane.v
rtl/spm/lmf_spm_arb.v
rtl/spm/lmf_spm_scrub.v
rtl/spm/lmf_spm_top.v
dv/unit/spm/tb_spm.sv
