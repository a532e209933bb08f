dv/sva/lmf_modmul_lane_chk.sv
dv/sva/lmf_modadd_chk.sv
dv/sva/lmf_modsub_chk.sv
dv/sva/lmf_bfly_r2_chk.sv
dv/sva/lmf_bfly_r4_chk.sv
dv/sva/lmf_modmul_lane_bind.sv
dv/sva/lmf_modadd_bind.sv
dv/sva/lmf_modsub_bind.sv
dv/sva/lmf_bfly_r2_bind.sv
dv/sva/lmf_bfly_r4_bind.sv
