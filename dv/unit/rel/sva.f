dv/sva/lmf_fifo_chk.sv
dv/sva/lmf_fifo_bind.sv
dv/sva/lmf_rel_top_chk.sv
dv/sva/lmf_rel_top_bind.sv
dv/sva/lmf_rel_kill_chk.sv
dv/sva/lmf_rel_kill_bind.sv
dv/sva/lmf_rel_wdog_chk.sv
dv/sva/lmf_rel_wdog_bind.sv
