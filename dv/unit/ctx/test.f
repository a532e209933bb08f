+incdir+rtl/include
rtl/common/lmf_rr_arb.v
rtl/common/lmf_fifo.v
rtl/common/lmf_ram_1r1w.v
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/ctx/lmf_ctx_regs.v
rtl/ctx/lmf_ctx_queue.v
rtl/ctx/lmf_ctx_admit.v
rtl/ctx/lmf_ctx_ring.v
rtl/ctx/lmf_ctx_state.v
rtl/ctx/lmf_ctx_job.v
rtl/ctx/lmf_ctx_top.v
dv/unit/ctx/tb_ctx.sv
