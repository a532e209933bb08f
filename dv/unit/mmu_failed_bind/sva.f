dv/sva/lmf_mmu_top_chk.sv
dv/sva/lmf_mmu_pool_chk.sv
dv/sva/lmf_mmu_ctl_chk.sv
dv/sva/lmf_mmu_ref_chk.sv
dv/sva/lmf_mmu_rsv_chk.sv
dv/sva/lmf_mmu_xlt_chk.sv
dv/sva/lmf_mmu_sweep_chk.sv
dv/sva/lmf_mmu_bind.sv
dv/sva/lmf_fifo_chk.sv
dv/sva/lmf_fifo_bind.sv
dv/sva/lmf_rr_arb_chk.sv
dv/sva/lmf_rr_arb_bind.sv
dv/sva/lmf_skid_chk.sv
dv/sva/lmf_skid_bind.sv
