dv/sva/lmf_host_top_chk.sv
dv/sva/lmf_host_top_bind.sv
