dv/sva/lmf_fifo_chk.sv
dv/sva/lmf_fifo_bind.sv
