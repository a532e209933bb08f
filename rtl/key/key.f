// top: lmf_key_top
+incdir+rtl/include
rtl/common/lmf_fifo.v
rtl/common/lmf_skid.v
rtl/common/lmf_ram_sp.v
rtl/common/lmf_ram_1r1w.v
rtl/common/lmf_secded_enc.v
rtl/common/lmf_secded_dec.v
rtl/common/lmf_res127.v
rtl/dma/lmf_dma_ops.v
rtl/dma/lmf_dma_xlt.v
rtl/dma/lmf_dma_plan.v
rtl/dma/lmf_dma_ids.v
rtl/dma/lmf_dma_drain.v
rtl/key/lmf_key_twid.v
rtl/key/lmf_key_top.v
