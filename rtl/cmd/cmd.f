// top: lmf_cmd_top
+incdir+rtl/include
+incdir+rtl/cmd
rtl/common/lmf_res127.v
rtl/common/lmf_secded_enc.v
rtl/common/lmf_secded_dec.v
rtl/common/lmf_rr_arb.v
rtl/common/lmf_fifo.v
rtl/common/lmf_ram_sp.v
rtl/common/lmf_ram_1r1w.v
rtl/cmd/lmf_cmd_store.v
rtl/cmd/lmf_cmd_param.v
rtl/cmd/lmf_cmd_sequencer.v
rtl/cmd/lmf_cmd_select.v
rtl/cmd/lmf_cmd_operand.v
rtl/cmd/lmf_cmd_expand.v
rtl/cmd/lmf_cmd_opdec.v
rtl/cmd/lmf_cmd_check.v
rtl/cmd/lmf_cmd_top.v
