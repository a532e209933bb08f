+incdir+rtl/include
rtl/common/lmf_res127.v
rtl/common/lmf_word_fetch.v
dv/unit/word_fetch/fetch_bench.sv
dv/unit/word_fetch/tb_word_fetch.sv
