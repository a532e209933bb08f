[options]
mode prove
timeout 900
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . lmf_dma_ids.v dma_ids.sv --top lmf_dma_ids_formal
prep -top lmf_dma_ids_formal

[files]
../../rtl/include/lmf_defs.vh
../../rtl/dma/lmf_dma_ids.v
dma_ids.sv
