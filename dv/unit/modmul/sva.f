dv/sva/lmf_modmul_lane_chk.sv
dv/sva/lmf_modmul_lane_bind.sv
