[gold]
read_verilog -sv -I gold/rtl/include gold/rtl/common/lmf_res127.v gold/rtl/ntt/lmf_ntt_plan.v gold/rtl/ntt/lmf_ntt_ctrl.v
prep -flatten -top lmf_ntt_ctrl
memory_map
opt_clean

[gate]
read_verilog -sv -I gate/rtl/include gate/rtl/common/lmf_res127.v gate/rtl/ntt/lmf_ntt_plan.v gate/rtl/ntt/lmf_ntt_ctrl.v
prep -flatten -top lmf_ntt_ctrl
memory_map
opt_clean

# The mutant changes start_slot only where start_valid is low. Both nets are left unmatched, so that
# each partition that reads them sees that correlation rather than two free inputs.
[match lmf_ntt_ctrl]
gold-nomatch start_slot
gold-nomatch start_valid

[strategy sat]
use sat
depth 1
timeout 20

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 1
