// top: lmf_host_top
+incdir+rtl/include
rtl/host/lmf_host_top.v
