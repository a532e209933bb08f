dv/sva/lmf_word_fetch_chk.sv
dv/sva/lmf_word_fetch_bind.sv
