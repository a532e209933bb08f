dv/sva/lmf_rr_arb_chk.sv
dv/sva/lmf_rr_arb_bind.sv
dv/sva/lmf_spm_arb_chk.sv
dv/sva/lmf_spm_arb_bind.sv
dv/sva/lmf_spm_scrub_chk.sv
dv/sva/lmf_spm_scrub_bind.sv
dv/sva/lmf_spm_top_chk.sv
dv/sva/lmf_spm_top_bind.sv
