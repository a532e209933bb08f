+incdir+rtl/include
rtl/host/lmf_host_top.v
dv/unit/host/tb_host.sv
