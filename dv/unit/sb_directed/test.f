+incdir+rtl/include
rtl/common/lmf_rr_arb.v
rtl/common/lmf_fifo.v
rtl/common/lmf_ram_1r1w.v
rtl/sb/lmf_sb_decode.v
rtl/sb/lmf_sb_slot.v
rtl/sb/lmf_sb_order.v
rtl/sb/lmf_sb_issue.v
rtl/sb/lmf_sb_rsv.v
rtl/sb/lmf_sb_fault.v
rtl/sb/lmf_sb_faults.v
rtl/sb/lmf_sb_top.v
dv/unit/sb/sb_bench.sv
dv/unit/sb_directed/tb_sb_directed.sv
