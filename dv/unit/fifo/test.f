+incdir+rtl/include
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/lmf_ram_1r1w.v
rtl/common/lmf_fifo.v
dv/unit/fifo/tb_fifo.sv
