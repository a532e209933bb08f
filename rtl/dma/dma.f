// top: lmf_dma_top
+incdir+rtl/include
rtl/common/lmf_fifo.v
rtl/common/lmf_skid.v
rtl/common/lmf_ram_1r1w.v
rtl/common/lmf_secded_enc.v
rtl/common/lmf_secded_dec.v
rtl/common/lmf_res127.v
rtl/common/lmf_res_check.v
rtl/dma/lmf_dma_ops.v
rtl/dma/lmf_dma_xlt.v
rtl/dma/lmf_dma_plan.v
rtl/dma/lmf_dma_ids.v
rtl/dma/lmf_dma_drain.v
rtl/dma/lmf_dma_land.v
rtl/dma/lmf_dma_store.v
rtl/dma/lmf_dma_wr.v
rtl/dma/lmf_dma_ring.v
rtl/dma/lmf_dma_front.v
rtl/dma/lmf_dma_rowbuf.v
rtl/dma/lmf_dma_stage.v
rtl/dma/lmf_dma_addr.v
rtl/dma/lmf_dma_top.v
