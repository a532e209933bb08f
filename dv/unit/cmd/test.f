+incdir+rtl/include
+incdir+rtl/cmd
rtl/common/macros/fakeram7_2048x39.v
rtl/common/macros/fakeram7_256x256.v
rtl/common/macros/fakeram7_64x256.v
rtl/common/macros/fakeram7_128x64.v
rtl/common/macros/fakeram7_256x32.v
rtl/common/macros/fakeram7_64x28.v
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/macros/fakeregfile_32x46.v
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
dv/unit/cmd/tb_cmd.sv
