+incdir+rtl/include
dv/bfm/lmf_axil_host_bfm.sv
dv/bfm/lmf_axi_mem_model.sv
dv/bfm/lmf_axi_key_model.sv
dv/unit/bfm_selftest/tb_bfm_selftest.sv
