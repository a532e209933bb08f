+incdir+rtl/include
+incdir+rtl/rel
rtl/common/lmf_fifo.v
rtl/common/lmf_ram_1r1w.v
rtl/rel/lmf_rel_wdog.v
rtl/rel/lmf_rel_scrub.v
rtl/rel/lmf_rel_kill.v
rtl/rel/lmf_rel_log.v
rtl/rel/lmf_rel_count.v
rtl/rel/lmf_rel_top.v
dv/unit/rel/tb_rel.sv
