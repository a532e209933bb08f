dv/sva/lmf_modadd_chk.sv
dv/sva/lmf_modsub_chk.sv
dv/sva/lmf_modadd_bind.sv
dv/sva/lmf_modsub_bind.sv
