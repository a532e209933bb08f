[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -lib lmf_ram_sp.v
read_verilog -sv gold_lmf_secded_dec.v gold_lmf_res127.v gold_lmf_key_twid.v key_twid_view.sv
hierarchy -top key_twid_view
proc
flatten
memory
expose -evert t:lmf_ram_sp
rename key_twid_view gold
design -stash gold

read_verilog -lib lmf_ram_sp.v
read_verilog -sv gate_lmf_secded_dec.v gate_lmf_res127.v gate_lmf_key_twid.v key_twid_view.sv
hierarchy -top key_twid_view
proc
flatten
memory
expose -evert t:lmf_ram_sp
rename key_twid_view gate
design -stash gate

# Both copies start from the same all-zero state, and reset is a free input from then on.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init

[files]
lmf_defs.vh gold/rtl/include/lmf_defs.vh
lmf_ram_sp.v gold/rtl/common/lmf_ram_sp.v
gold_lmf_secded_dec.v gold/rtl/common/lmf_secded_dec.v
gold_lmf_res127.v gold/rtl/common/lmf_res127.v
gold_lmf_key_twid.v gold/rtl/key/lmf_key_twid.v
gate_lmf_secded_dec.v gate/rtl/common/lmf_secded_dec.v
gate_lmf_res127.v gate/rtl/common/lmf_res127.v
gate_lmf_key_twid.v gate/rtl/key/lmf_key_twid.v
key_twid_view.sv key_twid_view.sv
