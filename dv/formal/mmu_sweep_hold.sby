[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . lmf_secded_enc.v lmf_secded_dec.v fakeregfile_128x64.v fakeregfile_64x64.v fakeregfile_32x46.v lmf_fifo.v lmf_ram_1r1w.v lmf_mmu_ecc_enc.v lmf_mmu_ecc_dec.v lmf_mmu_ref.v lmf_mmu_ctl.v mmu_sweep_hold.sv --top lmf_mmu_sweep_hold_formal
hierarchy -top lmf_mmu_sweep_hold_formal
# The queue outputs are free values, so the proof holds whatever the release engine and the
# pipeline behind stage 0 do.
select -assert-count 4 w:u_ctl.relq_count w:u_ctl.decq_count w:u_ctl.decq_valid w:u_ctl.sweepq_valid
cutpoint w:u_ctl.relq_count w:u_ctl.decq_count w:u_ctl.decq_valid w:u_ctl.sweepq_valid
prep -top lmf_mmu_sweep_hold_formal

[files]
../../rtl/include/lmf_defs.vh
../../rtl/mmu/lmf_mmu_defs.vh
../../rtl/common/lmf_secded_enc.v
../../rtl/common/lmf_secded_dec.v
../../rtl/common/macros/fakeregfile_128x64.v
../../rtl/common/macros/fakeregfile_64x64.v
../../rtl/common/macros/fakeregfile_32x46.v
../../rtl/common/lmf_fifo.v
../../rtl/common/lmf_ram_1r1w.v
../../rtl/mmu/lmf_mmu_ecc_enc.v
../../rtl/mmu/lmf_mmu_ecc_dec.v
../../rtl/mmu/lmf_mmu_ref.v
../../rtl/mmu/lmf_mmu_ctl.v
mmu_sweep_hold.sv
