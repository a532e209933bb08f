dv/sva/lmf_fifo_chk.sv
dv/sva/lmf_fifo_bind.sv
dv/sva/lmf_rr_arb_chk.sv
dv/sva/lmf_rr_arb_bind.sv
dv/sva/lmf_ctx_top_chk.sv
dv/sva/lmf_ctx_top_bind.sv
dv/sva/lmf_ctx_admit_chk.sv
dv/sva/lmf_ctx_admit_bind.sv
dv/sva/lmf_ctx_queue_chk.sv
dv/sva/lmf_ctx_queue_bind.sv
