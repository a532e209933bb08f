+incdir+rtl/include
+incdir+rtl/mmu
rtl/common/lmf_secded_enc.v
rtl/common/lmf_secded_dec.v
rtl/common/lmf_fifo.v
rtl/common/lmf_skid.v
rtl/common/lmf_rr_arb.v
rtl/common/lmf_ram_1r1w.v
rtl/mmu/lmf_mmu_ecc_enc.v
rtl/mmu/lmf_mmu_ecc_dec.v
rtl/mmu/lmf_mmu_slot.v
rtl/mmu/lmf_mmu_bind.v
rtl/mmu/lmf_mmu_ret.v
rtl/mmu/lmf_mmu_sweep.v
rtl/mmu/lmf_mmu_ref.v
rtl/mmu/lmf_mmu_ctl.v
rtl/mmu/lmf_mmu_xlt_ports.v
rtl/mmu/lmf_mmu_xlt.v
rtl/mmu/lmf_mmu_pool.v
rtl/mmu/lmf_mmu_rsv.v
rtl/mmu/lmf_mmu_top.v
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/macros/fakeregfile_64x64.v
dv/unit/mmu_failed_bind/tb_mmu_failed_bind.sv
