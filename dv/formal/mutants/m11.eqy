[gold]
read_verilog -sv -I gold/rtl/include -I gold/rtl/mmu gold/rtl/common/lmf_skid.v gold/rtl/mmu/lmf_mmu_rsv.v
prep -top lmf_mmu_rsv

[gate]
read_verilog -sv -I gate/rtl/include -I gate/rtl/mmu gate/rtl/common/lmf_skid.v gate/rtl/mmu/lmf_mmu_rsv.v
prep -top lmf_mmu_rsv

[strategy sat]
use sat
depth 1
timeout 20

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 1
