dv/sva/lmf_top_chk.sv
dv/sva/lmf_top_bind.sv
