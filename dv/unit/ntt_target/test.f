+incdir+rtl/include
+incdir+rtl/ntt
rtl/common/lmf_res127.v
rtl/common/lmf_modmul_lane.v
rtl/common/lmf_modadd.v
rtl/common/lmf_modsub.v
rtl/common/lmf_bfly_r2.v
rtl/ntt/lmf_ntt_plan.v
rtl/ntt/lmf_ntt_delay.v
rtl/ntt/lmf_ntt_ctrl.v
rtl/ntt/lmf_ntt_pages.v
rtl/ntt/lmf_ntt_seq.v
rtl/ntt/lmf_ntt_twl.v
rtl/ntt/lmf_ntt_gather.v
rtl/ntt/lmf_ntt_twmul.v
rtl/ntt/lmf_ntt_bfly.v
rtl/ntt/lmf_ntt_core.v
rtl/ntt/lmf_ntt_wbuf.v
rtl/ntt/lmf_ntt_top.v
dv/unit/ntt/ntt_bench.sv
dv/unit/ntt_target/tb_ntt_target.sv
