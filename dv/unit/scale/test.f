+incdir+rtl/include
+incdir+dv/upset
rtl/common/lmf_res127.v
rtl/common/lmf_fifo.v
rtl/mau/lmf_mau_rowq.v
rtl/mau/lmf_mau_results.v
rtl/mau/lmf_mau_xlt.v
rtl/mau/lmf_mau_banks.v
rtl/mau/lmf_mau_stream.v
rtl/mau/lmf_mau_slots.v
rtl/scale/lmf_scale_lane.v
rtl/scale/lmf_scale_ctrl.v
rtl/scale/lmf_scale_streams.v
rtl/scale/lmf_scale_top.v
dv/unit/scale/scale_bench.sv
dv/unit/scale/tb_scale.sv
