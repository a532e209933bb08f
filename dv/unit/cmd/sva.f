dv/sva/lmf_fifo_chk.sv
dv/sva/lmf_fifo_bind.sv
dv/sva/lmf_rr_arb_chk.sv
dv/sva/lmf_rr_arb_bind.sv
dv/sva/lmf_cmd_top_chk.sv
dv/sva/lmf_cmd_top_bind.sv
dv/sva/lmf_cmd_select_chk.sv
dv/sva/lmf_cmd_select_bind.sv
