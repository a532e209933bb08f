dv/sva/lmf_sb_top_chk.sv
dv/sva/lmf_sb_top_bind.sv
dv/sva/lmf_sb_order_chk.sv
dv/sva/lmf_sb_order_bind.sv
dv/sva/lmf_sb_slot_chk.sv
dv/sva/lmf_sb_slot_bind.sv
dv/sva/lmf_sb_issue_chk.sv
dv/sva/lmf_sb_issue_bind.sv
dv/sva/lmf_rr_arb_chk.sv
dv/sva/lmf_rr_arb_bind.sv
dv/sva/lmf_fifo_chk.sv
dv/sva/lmf_fifo_bind.sv
