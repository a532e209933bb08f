dv/sva/lmf_rr_arb_chk.sv
dv/sva/lmf_rr_arb_bind.sv
