dv/sva/lmf_top_chk.sv
dv/sva/lmf_top_bind.sv
dv/sva/lmf_word_fetch_chk.sv
dv/sva/lmf_fetch_share_chk.sv
dv/sva/lmf_word_fetch_bind.sv
dv/sva/lmf_top_cover_chk.sv
dv/sva/lmf_top_cover_bind.sv
dv/sva/lmf_fifo_chk.sv
dv/sva/lmf_fifo_bind.sv
dv/sva/lmf_skid_chk.sv
dv/sva/lmf_skid_bind.sv
dv/sva/lmf_unit_cover_chk.sv
dv/sva/lmf_unit_cover_bind.sv
