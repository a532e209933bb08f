dv/sva/lmf_skid_chk.sv
dv/sva/lmf_skid_bind.sv
