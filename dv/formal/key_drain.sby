[options]
mode prove
timeout 900
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . lmf_fifo.v lmf_dma_ops.v dma_drain.sv -G DONE_SOURCES=2 -G BUS_SOURCES=1 --top lmf_dma_drain_formal
prep -top lmf_dma_drain_formal

[files]
../../rtl/include/lmf_defs.vh
../../rtl/common/lmf_fifo.v
../../rtl/dma/lmf_dma_ops.v
dma_drain.sv
