# Lomami-FHE

Lomami-FHE is a multi-scheme fully homomorphic encryption engine for CKKS, BFV and TFHE ciphertexts,
written in Verilog-2005. It has 256 lanes of 32-bit RNS modular arithmetic, a negacyclic NTT from 1,024
to 65,536 points, an 8 MB SECDED scratchpad and 16 job contexts. Datapaths are residue-checked modulo
127 from the scratchpad's read port to its write port, so a detected fault is retried once and then
contained to the context that owns it.

```
            s_axil (registers)                                      irq
                 |                                                   ^
          +------v------+  register bus   +-------------------+      |
          |  host       |---------------->|  rel: kill, log,  |------+
          +------+------+                 |  counters, wdog   |--> kill to every unit
                 |                        +-------------------+
          +------v------+  ring port
          |  ctx: rings,|<---------------------------------------+
          |  admission  |--desc/param--+                         |
          +------+------+              |                         |
                 | adm/jrel     +------v------+                  |
                 |              |  cmd: seq   |                  |
                 |              |  store, 16  |                  |
                 |              |  sequencers |                  |
                 |              +------+------+                  |
          +------v------+  bind/rsv/ret|dispatch                 |
          |  mmu: hdl,  |<------>+-----v-------+                  |
          |  versions,  |        |  sb: 32-entry window, 3 issues |
          |  free FIFOs |        +--+----+----+----+----+----+----+
          +------^------+   issue   |    |    |    |    |    |
                 | translation  +---v+ +-v--+ +v---+ +v----+ +v---+ +v---+
                 +--------------|mau | |ntt | |perm| |scale| |dma | |key |
                                +--+-+ +--+-+ +-+--+ +--+--+ ++--++ ++--++
                                   |      |<----twiddles-----------+  |
                                +--v------v-----v-------v------v--+   |
                                |  spm: LANES x 4 banks, SECDED   |   |
                                +---------------------------------+   |
                                                      m_axi_data <----+   m_axi_key
```

## Features

- One clock and one synchronous active-low reset. AXI4-Lite register slave, a 512-bit AXI4 data master
  with 32 data bursts in flight and ring traffic on IDs of its own context, and a read-only 512-bit key master with 32 bursts.
  Both masters take read data and write responses in the cycle they are offered.
- 16 contexts with descriptor rings in host memory, admission in arrival order against per-context page
  quotas, parameter blocks, completion records, per-context host address windows and one interrupt.
- A command expander with a loadable sequence store (three nested loops, base-plus-stride operands,
  entries guarded by a bound, and a tree mode whose variable halves at every level). The shipped
  microcode covers these procedure commands, each run through `lmf_top` against the model:

  | scheme | commands | top-level tests |
  | --- | --- | --- |
  | TFHE | `EXT_PRODUCT`, `CMUX`, `SAMPLE_EXTRACT`, `BLIND_ROTATE`, `LWE_KEYSWITCH`, `PACK` (LWE-to-RLWE packing, the whole tree of 2 to 64 samples in one command, sequence 24, or one merge per command) | `top_ext_product_*`, `top_cmux_*`, `top_sample_extract_*`, `top_blind_rotate_*`, `top_lwe_keyswitch_*`, `top_pack_*` and `top_pack_tree_*` (2, 8 and 32 samples at N = 1,024, 8 at N = 2,048), a programmable bootstrap of one sample at N = 1,024 (`top_bootstrap_1024`), and four bootstraps under a uniform binary ring secret in four contexts (`top_bootstrap_dense_1024`) |
  | CKKS | `RESCALE`, `MOD_LOWER` (level drop), `MOD_RAISE`, `KEYSWITCH` (hybrid RNS with digits of 1 to 3 primes and as many special primes, ending over Q), `CMULT` with relinearization, `ROTATE`, and the last three at every level from L down to 1 with one key made for L (sequences 25 to 27, digits of 2 primes and 2 special primes) | `top_rescale_*`, `top_mod_lower_*`, `top_mod_raise_*`, `top_keyswitch_*` (N = 1,024 to 4,096, dnum 1 to 3), `top_cmult_*` and `top_rotate_*` (digits of 1 to 3 primes), a chained multiply, rescale and rotate followed by a job of another degree (`top_ckks_chain_2048`), one L = 4 key used at levels 4, 3 and 1 (`top_keyswitch_levels_2048`), a `CMULT`, `RESCALE`, `ROTATE`, `CMULT`, `RESCALE` chain on one key (`top_ckks_levels_chain_2048`), and a key switch at N = 65,536 and L = 5 under `make top-target` (`top_keyswitch_levels_65536`) |
  | BFV | modulus switching with rounding (`MOD_LOWER`, sequence 14), multiply with relinearization over one prime (`CMULT`, sequence 23) and over L primes in the full-RNS form of Bajard, Eynard, Hasan and Zucca (`CMULT` steps 28 to 31, then `KEYSWITCH`) | `top_bfv_mod_switch_*`, `top_bfv_mul_1024` and `_4096` (one prime), `top_bfv_mul_l2_4096` and `_l3_4096`, two multiplies in a row at L = 3 (`top_bfv_mul_depth2_4096`), and parameter blocks that break the limits (`top_bfv_mul_limits_1024`) |

- A 32-entry scoreboard that binds operands at dispatch, issues up to three micro-operations per cycle and
  reissues a micro-operation once after a residue failure, with its sources still held. The binding
  port takes one micro-operation per cycle and returns each bind result by tag.
- A memory manager with versions, page-list blocks, eight interleaved free FIFOs, reference counts and
  reservations. Its control pipeline has a bind lane and a release lane, each taking one step per
  cycle. A kill is acknowledged only after every retire of the context has been applied.
- A banked scratchpad of LANES x 4 single-port banks with SECDED, poison, a write-port residue recheck, a
  patrol scrubber and zeroing after reset.
- Operation fields (modulus, Montgomery constant, select codes, constants, poison) reach the lanes of
  the arithmetic and scaling units through copy registers per group of 16 lanes, and the scratchpad's
  bank arbiters, scrubber and read pipeline have a copy per group of 16 lanes. The arithmetic unit
  checks each group's modulus copies against the modulus residue and its control copies against a
  parity bit.
- Execution units: modular arithmetic (add, subtract, negate, Montgomery multiply, scalar multiply,
  multiply-accumulate, base conversion, multiply-accumulate by one scratchpad word broadcast to every
  lane), NTT (constant-geometry radix-4 and radix-2 passes, forward and inverse), permutation
  (automorphisms in both forms, monomial multiplication by an immediate exponent or by one read from
  the scratchpad, sample extraction),
  scaling and decomposition (rounded division, quotient and remainder, signed gadget decomposition), data
  DMA, and the key and twiddle streamer with tagged twiddle slots released per context.
- Residues modulo 127 on every word from SECDED decoder to SECDED encoder, and also on the per-operation
  constants (q, the Montgomery and Barrett constants, scalar and immediate operands, twiddle words) from
  the decoder of the RAM that holds them to the unit that applies them. A poisoned word leaves the
  scratchpad with a residue one off its data, so a lost poison bit fails the next check, and a poison
  bit raised on a good word fails the write-port check and is retried. The sign and page tags that
  `AUTO_COEF` carries beside each word across the permutation network have a parity bit, and a lane
  whose tag fails is not written.
- A reliability unit with the context-kill sequencer, per-job watchdogs, per-unit fault counters and an
  error log. A kill never waits for bursts on the bus, and only the faulted context's record waits for
  its own bursts to drain. A killed operation's entry in the DMA and streamer tables is freed while
  its bursts drain, and a dispatch or issue offer of a context under kill is dropped. Fault codes are listed in the interface specification, including a code of its own for a
  source handle that is not mapped.
- The RTL has no test ports. Testbenches flip stored bits by hierarchical name (`dv/upset/`).

The specification is in `doc/interface.rst` (ports, registers, descriptors, commands, micro-operations)
and `doc/units.rst` (ports between units). `doc/architecture.rst` describes the microarchitecture,
`doc/protocol_model.rst` the Murphi models of the scoreboard and memory manager, `doc/design_review.rst`
the review findings, `doc/synthesis.rst` the synthesis flow and timing, and `doc/verification.rst` the
testbench and test plan. The software register header is `sw/lmf_regs.h`, and `sw/seqasm.py` assembles
the microcode in `sw/microcode/`.

## Running the checks

The test command is `bash .ci/run`. It installs NumPy and galois with pip, then runs `make lint`, `make
test`, `make coverage`, `make elab`, `make formal` and `make mutants` and ends with `N passed, N failed`.

| command | what it runs | in CI |
| --- | --- | --- |
| `make test` | every test in `dv/unit` and `dv/top` in Verilator 5.052, and in Icarus 13 where the test's `sims` file lists it (most unit tests, `top_regs`, `top_reset`) | yes |
| `make coverage` | line, branch and cover point coverage of the Verilator runs of `make test` (runs the suite when its data is missing or stale), at least 90 % of lines and of branches, exclusions in `dv/coverage/exclusions.tsv`, cover points not yet hit in `dv/coverage/known_misses.tsv` | yes |
| `make formal` | SymbiYosys proofs in `dv/formal`: scoreboard order and single reissue, page pool, kill sweep bound, burst IDs, the DMA and streamer operation tables under a kill, the kill sequencer, the round-robin arbiter | yes |
| `make lint` | Verilator `-Wall` and slang on every shipped build, `lmf_top` at full size | yes |
| `make elab` | Yosys reads every build at 16 lanes and `lmf_top` also at 32 lanes, where it takes every generate branch of the 256-lane block, and fails on latches, loops, undriven or multiply driven nets | yes |
| `make mutants` | the 30 rows of `dv/mutants.tsv`, each a deliberate one-line RTL bug applied to a copy, against its unit test in Icarus | yes |
| `make mutants-proof` | equivalence proofs (eqy, SymbiYosys) of the mutants that no test can kill | no |
| `make top-target` | the 256-lane top-level tests: the two targets and the 65,536-point key switch (about 40 minutes) | no |
| `make model` | the two Murphi models under Rumur (apt package `rumur`) | no |
| `make synth-unit` | ASAP7 slow-corner synthesis and timing of the multiplier lane, the radix-4 butterfly and a scratchpad slice | no |
| `make synth` | full-size hierarchical synthesis and unit-by-unit timing (see the known issues) | no |
| `make pnr` | the stock OpenROAD flow on ASAP7 for the units in `PNR_BLOCKS` at 16 lanes (`syn/reduced.mk`), to routing and both corners, with `syn/unit.sdc` | no |
| `make netlist-sim` | each `PNR_BLOCKS` unit's synthesized netlist in place of its RTL inside `lmf_top`: `top_ext_product_1024` in Verilator, and a reset from X in Icarus | no |

Top-level tests share one Verilator build of the harness for each size and choose the test at run time
(`+test`, `+casedir`). The tools are expected on the machine: Verilator, Icarus Verilog, slang, Yosys with
`read_slang`, SymbiYosys and eqy, OpenSTA, and the ASAP7 platform of the OpenROAD flow scripts under
`$FLOW_HOME`.

## Measured results

Each figure below was printed by the test or target named beside it. The design targets are those of
the requirements.

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| 65,536-point forward NTT of a resident limb through `lmf_top`, 256 lanes and 2,048 pages, cold twiddle table | 4,689 cycles | 4,800 | `make top-target` (`dv/top/top_target_ntt`) |
| the same with the table prefetched | 4,719 cycles | 4,800 | `make top-target` (`dv/top/top_target_ntt`) |
| the NTT unit alone, cold and prefetched | 4,669 and 4,201 cycles | 4,800 | `make test` (`dv/unit/ntt_target`) |
| eight back-to-back products of resident 65,536-word limbs through `lmf_top`, 256 lanes and 2,048 pages, per product | 278.12 cycles | 284 (90 % of peak) | `make top-target` (`dv/top/top_target_mul`) |
| one such product alone, doorbell-to-record difference, no target | 296 cycles | none | `make top-target` (`dv/top/top_target_mul`) |
| eight back-to-back products of resident 4,096-word limbs at 16 lanes (256 rows each, the proxy of the 256-lane target), per product, shipped lane and lane two stages deeper | 278.12 and 276.87 cycles | 284 (90 % of peak) | `make test` (`dv/top/top_mul_rate`, `top_mul_rate_deep`) |
| one such product alone, doorbell-to-record difference, no target | 296 cycles | none | `make test` (`dv/top/top_mul_rate`) |
| the arithmetic unit alone at 256 lanes, one product, issue to completion, shipped lane and lane two stages deeper | 282 and 282 cycles | 284 | `make test` (`dv/unit/mau_target`, `mau_target_deep`) |
| first limb read of the first job after reset, from its doorbell, after reset and after a reset in mid-traffic | 140 cycles each | 300 | `make test` (`dv/top/top_first_read`) |
| pages of a faulted context holding 1,920 of 2,048 pages back in use, from the abort to the admission of a job needing them, two other contexts running | 279 cycles | 5,000 | `make test` (`dv/top/top_contain_release`) |
| the same release with fifteen other contexts running chains of products and sums, from the abort to the kill acknowledge | 375 cycles | 5,000 | `make test` (`dv/top/top_contain_release_busy`) |
| those fifteen contexts' retire rate in the 5,000 cycles after the abort against the 5,000 before | 5.2 % higher | at most 1 % lower | `make test` (`dv/top/top_contain_release_busy`) |
| other contexts' work across a fault, beside the victim's whole job and with the fault | 13,113 and 12,860 cycles | at most 1 % more | `make test` (`dv/top/top_contain_throughput`) |
| the same work alone and with the fault, so that only the kill and the victim's work up to it are compared | 12,699 and 12,833 cycles, 1.06 % more (fails, known) | at most 1 % more | `make test` (`dv/top/top_contain_throughput_alone`) |
| four contexts aborted together, each with a read held by memory for 16,000 cycles, from the last abort to the admission of a job needing their pages | 109 cycles | 5,000 | `make test` (`dv/top/top_kill_four_held`) |
| two contexts aborted while the window is full behind reads held for 8,000 cycles, one of them with its LOAD waiting for a slot, abort to the admission of a job needing their pages, and to each record | 38, 19 and 40 cycles | 5,000 | `make test` (`dv/top/top_kill_full_window`) |
| a 224-page job of a live context beside four aborts with reads held for 6,000 cycles, from the last abort to its admission, and its job time against the same job alone | 96 cycles, 479 against 479 cycles | 5,000, at most 1 % more | `make test` (`dv/top/top_kill_held_loads_live`) |
| five contexts faulted by a SLVERR, a watchdog and three aborts, from the last abort to the admission of the job needing the aborted contexts' pages | 76 cycles | 5,000 | `make test` (`dv/top/top_kill_mixed_causes`) |
| a running context's retire rate across those five faults | 1.16 % lower (fails, known) | at most 1 % lower | `make test` (`dv/top/top_kill_mixed_causes`) |
| a running context's retire rate in the 5,000 cycles after those aborts against the 5,000 before | no drop (0.00 %) | at most 1 % lower | `make test` (`dv/top/top_kill_four_held`) |
| four contexts aborted with their descriptor fetches held by memory for 16,000 cycles and a fifth with no bursts: last abort to the admission of a job needing their pages, the fifth's abort to its record, and a running context's job beside them against alone | 59 cycles, 87 cycles, 12,003 against 12,001 cycles | 5,000, 5,000, at most 1 % more | `make test` (`dv/top/top_kill_ring_held`) |
| two contexts aborted with their twiddle table fills held by memory: a third aborted context's record after its abort, and a live context's transform job against the same job before the aborts | 111 cycles, 3,953 against 3,953 cycles | 5,000, at most 1 % more | `make test` (`dv/top/top_kill_twiddle_held`) |
| nine contexts aborted together beside six busy ones: pages back after the last abort, the last record, and the busy contexts' retire rate | 408 cycles, 410 cycles, 0.63 % higher | 5,000, 5,000, at most 1 % lower | `make test` (`dv/top/top_kill_nine_busy`) |
| abort of the admission queue's head waiting for pages, abort to its record, and to the admission of the job behind it | 25 and 17 cycles | 5,000 | `make test` (`dv/top/top_abort_queue_head`) |
| dispatch from 1, 2, 8 and 12 contexts of sequences of 255 NOPs, released together, cycles between one context's micro-operations | 8.00, 8.00, 8.00 and 12.00 | 8, 8, 8 and 12 | `make test` (`dv/top/top_dispatch_rate`) |
| the same with FREEs of unmapped handles from 8 contexts | 8.00 cycles | 8 | `make test` (`dv/top/top_dispatch_rate`) |
| a mix of one ADD over a mapped handle, one FREE of a mapped handle, one MONO, 31 FREEs of unmapped handles and NOPs in each pass of 128, from 8 contexts, 16 lanes, N = 1,024 | 8.18 cycles as printed, 3,144 for 384 (fails the test's limit, known) | 8.19 by the binding rates of the interface specification (131 bind steps a pass); the test holds 8 | `make test` (`dv/top/top_dispatch_mix_16`) |
| a mix of 11 operations on limbs (ADD, NEG, MONO, FREE of mapped handles) and 5 NOPs in each pass of 16, from 8 contexts, 256 lanes, N = 1,024 | 64.50 cycles (fails) | 12.5 by the binding rates (25 release steps a pass); the test holds 8 | `make top-target` (`dv/top/top_dispatch_mix`, run on its own) |
| FAULT_COUNT[6] after a LOAD with two bursts answered SLVERR, FAULT_COUNT[7] after such a KEY_LOAD, and FAULT_COUNT[6] after an error on a held read of an aborted LOAD | 2, 2 and 1 | 2, 2 and 1 | `make test` (`dv/top/top_count_data_slverr`, `top_count_key_slverr`, `top_count_held_abort`) |
| fault campaign through `lmf_top`: single-bit upsets on scratchpad read data and on arithmetic lanes during a mixed CKKS and TFHE stream, four runs | 2,000 upsets: all 1,098 scratchpad upsets corrected, 893 of 893 live lane upsets retried, 8 masked by the campaign's rules, 1 on an idle register, 0 silent | every scratchpad upset corrected, 99 % of lane upsets retried, 0 silent | `make test` (`dv/top/top_upset_campaign_1` to `_4`) |
| programmable bootstrap of one LWE sample, N = 1,024, n = 16, doorbell to record | 512,317 cycles | none | `make test` (`dv/top/top_bootstrap_1024`) |
| four bootstraps under a uniform binary ring secret, one per context, first doorbell to each record | 1,317,369 to 1,329,605 cycles | none | `make test` (`dv/top/top_bootstrap_dense_1024`) |
| whole-tree `PACK` of 2, 8 and 32 samples at N = 1,024 and of 8 at N = 2,048, doorbell to record | 67,911, 96,490, 247,378 and 200,548 cycles | none | `make test` (`dv/top/top_pack_tree_*`) |
| BFV multiply over three primes with relinearization, N = 4,096, 16 lanes, job cycles in the record | 777,680 cycles | none | `make test` (`dv/top/top_bfv_mul_l3_4096`) |
| key switch at N = 65,536 and L = 5, 256 lanes, admission to record | not measured, the run was stopped by the target's one-hour limit on a loaded host (1,063,823 cycles on a tree before the arithmetic unit's present lane and the scratchpad's bank arbiters) | none | `make top-target` (`dv/top/top_keyswitch_levels_65536`) |
| 65,536-word limb load, 512 cycles of memory latency, ring traffic running | 4,096 beats in 4,829 cycles | none | `make test` (`dv/unit/dma_rate`) |
| 4,096-word store at 256 lanes | 443 cycles | 444 (the two-row flop queue) | `make test` (`dv/unit/dma_rate`) |
| pages of a killed context returned in the memory manager, others allocating | 1,984 pages in 299 cycles | 5,000 cycles | `make test` (`dv/unit/mmu_release`) |
| single-bit upsets in every register of the multiplier lane (Verilator) | 2,872 injected, 0 silent | 0 silent | `make test` (`dv/unit/modmul`) |
| single-bit upsets in the modular adder and subtractor | 3,376 injected, 0 silent | 0 silent | `make test` (`dv/unit/modadd`) |
| line and branch coverage of the RTL over the Verilator runs of `make test`, exclusions listed with reasons | 99.8 % of 6,280 lines and 98.9 % of 2,364 branches | 90 % each | `make coverage` |
| cover points of the bound checkers | 202 of 257 hit, the other 55 listed as known misses | every point | `make coverage` |
| formal proofs | 11 proofs pass, 10 unbounded and the page pool bounded at 10 cycles | every proof | `make formal` |
| mutants | 26 killed, 3 proved equivalent, 1 waived, 0 survived | 30 rows, at most 2 waived | `make mutants`, `make mutants-proof` |
| protocol models: scoreboard and memory manager messages, their pipeline, the memory manager's four-stage control pipeline with the clean-context check and the reservation hold, the streamer's twiddle slots, this tree | 519,614, 835,128, 1,159,637 and 866,660 states, no error | no error | `make model` |
| layout of `lmf_host_top` at 16 lanes, 2,500 ps | 1,436 cells, slow corner setup +1,262.2 ps and hold +22.8 ps, fast corner +1,361.4 ps and +1.8 ps, 0 router violations | no negative slack, 0 violations | `make pnr` |
| netlists of `lmf_host_top` and `lmf_rel_top` in `lmf_top` | `top_ext_product_1024` passes, every control output known after a reset from X (host netlist of 1,032 cells, reliability unit netlist of 38,291 cells, this tree) | pass | `make netlist-sim` |
| CI, `bash .ci/run` on a clean clone of this tree's RTL and tests, eight cores, not pinned, beside other jobs | 27 minutes (lint 135 s, test 1,038 s, coverage 4 s, elab 175 s, formal 110 s, mutants 168 s), 8,663 CPU s, `198 passed, 0 failed` | 60 minutes on two cores, ten minutes aimed at | `.ci/run` |

`make synth` synthesizes bottom up, as a hierarchical chip flow does (`syn/synth_full.sh`, method in
the synthesis note). Each module repeated per lane is synthesized flat once and timed, and its timing
model is written. Each unit is then synthesized at full size (256 lanes, 2,048 pages) with those
modules as black boxes carrying their models, so the permutation network, the bank mapping, the NTT
data network and the operand routing are timed at their real width. The glue of `lmf_top` is timed
last. Slow corner, 2.5 ns, ASAP7, before placement, cells and area without the macros:

| module | worst setup slack | cells | cell area | measured by |
| --- | --- | --- | --- | --- |
| leaf `lmf_modmul_lane` (four operand widths) | +303.8 to +411.0 ps | 15,083 to 15,921 | 2,148.9 to 2,432.9 um2 | `make synth` step |
| leaf `lmf_ntt_bfly`, with the checked middle modulus of the two-stage adder | +677.9 ps | 20,798 | 3,177.1 um2 | `make synth` step |
| leaf `lmf_mau_lane`, two-stage adder | +500.6 ps | 17,063 | 2,506.2 um2 | `make synth` step |
| leaf `lmf_scale_lane` | +221.7 ps | 30,714 | 4,243.6 um2 | `make synth` step |
| leaf `lmf_spm_lane` (four `fakeram7_2048x39`) | +661.1 ps | 7,377 | 900.9 um2 | `make synth` step |
| `lmf_host_top` | +1,564.3 ps | 1,007 | 152.2 um2 | `make synth` step |
| `lmf_ctx_top` | +85.8 ps | 88,192 | 12,313.2 um2 | `make synth` step |
| `lmf_cmd_top`, before the guarded entries and the tree mode | +168.8 ps | 69,263 | 9,737.2 um2 | `make synth` step |
| `lmf_sb_top` | +397.4 ps | 131,480 | 18,386.5 um2 | `make synth` step |
| `lmf_mmu_top`, before the bound on the kill sweep's wait and the sweep's marks of written handles (4,096 flops) | +33.2 ps | 89,242 | 11,552.2 um2 | `make synth` step |
| `lmf_rel_top` | +1,143.6 ps | 34,372 | 4,905.7 um2 | `make synth` step |
| `lmf_key_top` | +353.7 ps | 138,668 | 19,870.8 um2 | `make synth` step |
| `lmf_dma_top` (91 macros), before the store landing queue left its 41 macros | +237.4 ps | 192,823 | 28,215.4 um2 | `make synth` step |
| `lmf_scale_top` (64 lanes as timed black boxes, constant copies per 16 lanes) | +508.2 ps | 2,638,868 | 368,194.9 um2 | `make synth` step |
| `lmf_spm_top` (256 lanes as black boxes, 1,024 macros) | not timed, OpenSTA's first timing update did not end on 272,634 port bits | 1,903,681 | 232,532.5 um2 | `make synth` step |
| glue of `lmf_top` on nine unit timing models and the scratchpad's netlist | +235.5 ps, fails for the missing models of `lmf_mau_top`, `lmf_ntt_top` and `lmf_perm_top` | | | `make synth` step |
| `lmf_mau_top` with the present lane and field copies, `lmf_ntt_top`, `lmf_perm_top` | not run | | | |

Each row is one step of the flow (`syn/synth_unit.sh`, as `make synth` runs it), run on its own on
the tree of that time, which the synthesis note gives. A complete `make synth` run has not been made,
so no total is given. The glue step times `lmf_top` with each unit as the timing model that its own
step wrote (`write_timing_model`), so every path from one unit's register to another's is timed once.

## Known issues

Tests listed in `dv/known_failing.txt` run in `make test` and are reported as KNOWN without failing it.

- In `top_contain_release_busy` only four of the other contexts' jobs fit beside the faulted
  context's 1,904 pages at 16 lanes (the smallest limb takes 16 pages), so the others' rate still
  depends on admission and rises after the abort. Its checks that a kill does not pause other
  contexts (longest bind wait and retire gap during the kill against the longest before it) depend on
  the load: they pass with 0 against 0 cycles and 105 against 110 here, and failed for two other
  chain lengths that were tried. The memory manager's kill sweep waits while more than two versions
  queue for release, for at most four bind or retire steps of other contexts. Neither the hold nor
  its bound is in the Murphi control pipeline model, and the bound is proved in pipeline steps
  (`make formal`), not measured in cycles under a steady stream of releases.
- `top_kill_mixed_causes` fails (known failing) on a running context's retire rate, which drops by
  1.16 % across five faults of three causes against the 1 % limit. The kills themselves do not slow
  it (`top_kill_four_held` passes with no drop). The drop comes from the job admitted into the
  aborted contexts' pages: its LOAD and STORE share scratchpad banks with the running context's
  ADDs, which took 127, 155 and 134 cycles instead of 118 in a traced run while the bank arbiters
  held the arithmetic unit's first read port for 40 cycles and its write port for 22 (traced on the
  tree before the sweep change, not on this one). One context killed while the fifteen others free
  versions as fast as they can has no top-level test.
- Kills are served one at a time. Each sweep visits the handles that its context has written, other
  than by FREE, since its last sweep, so a context that has written all 256 handles still takes 256
  release-lane steps, and beside a stream of retire steps that fills the release lane a kill sweep
  gets every other cycle. More than about nine such contexts faulted together beside such a stream
  would get their pages back after more than 5,000 cycles (worked from the documents, not run). Nine
  contexts with few written handles aborted together beside six busy ones have their pages back 408
  cycles after the last abort (`top_kill_nine_busy`).
- No test of the suite holds the time from a JOB_END retire to its record's write address that the
  interface specification (Jobs) gives. Its figures come from traces of a copy of this tree outside
  the suite, at 16 lanes with N = 1,024, 2,048 and 4,096 (2, 4 and 8 cycles a written handle) and at
  64 lanes with N = 1,024 (1 cycle a handle), 24 to 26 cycles on top. The 256-lane case was not run.
- No test of the suite aborts a context whose OK record waits for room in a full completion ring
  (the interface specification, Requests that meet, gives the OK record first, then the fault record).
- A killed operation's bursts held by memory keep their AXI IDs and credits until they return, as
  the interface specification (Faults and abort) states, and later bursts on the same ID wait behind
  them, so the other contexts keep their throughput only while memory holds few such bursts. Dead
  bursts of abandoned twiddle fills likewise keep their key master IDs and credits, so three
  abandoned 192-beat fills whose reads memory holds can take all 32 IDs, and live key loads and
  table fills then wait for those reads (worked from the documents, not run). A stopped operation
  that is not killed (an error response on one of its bursts) keeps its table entry until its bursts
  drain. A completion record in flight at a kill is kept, but no test puts one there.
- Faulted contexts that wait for their kill keep their window credit. Not tested.
- A fault reaches its context two cycles after its report, so a JOB_END that retires in those cycles
  (a job that ends exactly at its watchdog budget) still gets an OK record, followed by a fault record
  with no job. The watchdog counts until the job's record is written, so a job that met its budget
  but waits on a full completion ring can be faulted after its OK record.
- A FAULT_CLEAR written while the context still drains its bursts is ignored by the context manager
  but releases the context in the reliability unit, so a late error response of the dead job starts a
  second kill and a second record. An aborted admission head is answered only when its own kill
  starts, so the contexts queued behind it wait for every kill ahead of it. Neither is tested.
- A bind that fails after some of its steps are taken changes its destination handle, although the
  documents say that a refused bind binds nothing. `mmu_failed_bind` fails (known failing): after a
  COPY or ADD refused with `FAULT_UNMAPPED`, a STORE of the unmapped destination is bound, and a
  STORE of a committed destination is bound to a version without pages. No page is lost, the kill
  sweep returns the stray versions, and the faulted context issues nothing more, so the effect stays
  in that context (`dv/unit/mmu_failed_bind`, unit level only).
- `top_contain_throughput_alone` fails (known failing). Against the two other contexts run alone,
  the fault costs them 12,833 against 12,699 cycles (1.06 %, limit 1 %). This baseline also
  charges the victim's work up to the abort to the kill. A variant run outside the suite, with the
  victim halted at the abort point instead, gave 13,111 cycles with the fault against 13,222 halted.
  `top_contain_throughput` keeps the victim's whole job in its baseline and passes.
- Micro-operations on limbs from 8 contexts: the interface specification (Expansion) gives 8 cycles
  per micro-operation of each context only for micro-operations that bind and release in one step
  each, and the binding rates for streams with limbs. `top_dispatch_mix_16` and `top_dispatch_mix`
  still hold their mixes to 8 cycles and fail. At 16 lanes each pass of 128 micro-operations takes
  131 bind steps, 8.19 cycles per micro-operation of a context at the binding rates, and
  `top_dispatch_mix_16` measures that rate: 8.18 as printed (3,144 cycles for 384, 8.1875), over its
  limit of 3,080 (known failing). At 256 lanes each pass of 16 takes 24 bind and 25 release steps,
  12.5 cycles at the binding rates (worked from the interface specification), and `top_dispatch_mix`
  measures 64.50, so the block misses its own rates there. One-limb ADDs alone from 8 contexts left
  the arithmetic unit one ADD every 42 cycles, and MONOs alone left the permutation unit one every
  19 (runs of the 256-lane build outside the suite, with sequences that are not committed, on the
  tree before the retire, sweep and ring changes). Traces at 16 lanes show overhead per operation in
  both units: the permutation unit holds one operation and takes no other until its rows are written
  (50 cycles of overhead on a 64-row MONO), and the arithmetic unit's write stream asks for the next
  operation's destination translation only after the current one completes (17 cycles on a 64-row
  ADD). The 256-lane intervals were not traced, and the 16-lane intervals do not add up to the
  256-lane figures, so the cause at 256 lanes is inferred, not shown.
- The two lanes of the memory manager meet in one cycle in the directed cases of `dv/unit/mmu_lanes`
  (a source bind beside the retire that drops an older reference, a destination bind that replaces a
  version beside a reader's retire, a FREE beside its writer's commit, job releases and kills beside
  another context's traffic), timed from the documented pipeline latencies rather than seen at the
  ports. When both lanes find a control-RAM double error in one cycle, only the bind lane's is
  logged, and no test makes one. Deferred drops go ahead of the sweep in the release lane, bounded
  by the window but without a proof.
- The bind queue of four hides short stalls from the bind port, so `kill_bind_wait` in
  `top_contain_release_busy` sees a pause only once the queue fills. The scoreboard's unit test
  returns bind results in transfer order only.
- An NTT operation stops on a failed translation (`xlt_rsp_err`) as on a kill, but only
  `dv/unit/ntt` makes the memory manager answer with it. The key streamer's testbench never drives it.
  The permutation unit writes the zero pages of a failed answer into its tables, and they stay unused
  only because `op_stop` rises before its generator leaves `G_WAIT`.
- The permutation unit clears every lane's accumulators while `op_stop` is high, which at 256 lanes
  is about 6,900 flops driven from one OR of two registers, and `lmf_perm_top` has not been
  synthesized. The stopped `AUTO_COEF` case runs in the 16-lane `perm` test, not in `perm_full`, and
  `top_kill_auto_coef_sweep` stops the operation by abort only. That the live `AUTO_COEF` is the
  unit's next operation there is arranged by timing, not checked.
- The top-level checker sees the order of one ID's read bursts only through where `RLAST` falls, so
  two bursts of equal length returned in swapped order are caught only by the data compare. The unit
  checkers `lmf_dma_top_chk` and `lmf_key_top_chk` allow two bursts per ID and check no order.
- `EXTRACT` with CNT above 0 faults with `LMF_FAULT_UNCORR` (only one destination handle is bound),
  while the reference model ignores CNT. No test covers it. Words 2 to 4 of fault records are not
  checked by any test, because the record mask leaves them out.
- `top_bfv_mod_switch_f1` has the reference model run the command as `RESCALE` with the same
  operands, because the model's `bfv_mod_switch` takes no f, and checks the result against
  round(c / q_l) from its definition.
- The kill tests see a context's pages back at the waiting job's parameter-block read, so each
  5,000-cycle figure also holds the admission and the fetch issue. A held read also holds back later
  bursts on its AXI ID.
- Some upsets have no check: the immediate descriptor word before the expander's sum, the gadget word,
  the scaling unit's setup registers for one cycle each, translated page addresses, addresses,
  strides, permutation exponents once checked, sample indices, and the page index and drop flag of an
  `AUTO_COEF` word inside the permutation unit's subtractors, after their parity check. An upset on a
  translated page index can send a result into another context's page. An uncorrectable word in a
  key buffer half is reported as a residue failure.
- Each group of 16 scratchpad lanes forms its bank grant from its own copy of the arbiter's ring
  pointer. An upset in one copy can make that group serve another requesting port than the one the
  arbiter granted, until the bank's next grant, and nothing compares the group grants with the
  arbiter's. The group's lanes would then read or write at the other port's page with good residues,
  which is a silent corruption path. The campaign does not draw these registers. A compare of every
  group grant against the arbiter's grant, failing the access as uncorrectable, is the planned fix.
- The campaign's masked class rests on three rules that the injector decides: a butterfly's middle
  modulus register read only by the range check, a flip of `qinv_reg` that leaves m unchanged, and a
  permutation network tag bit outside `AUTO_COEF`. The stream runs no `AUTO_COEF`, so the tag parity
  is tested only in `dv/unit/perm` and `perm_full`.
- An upset of a lane group's poison copy in the arithmetic unit ends the operation with `ST_UNCORR`
  and faults the context instead of a reissue, as an upset of the slot's own poison flag does. A
  use-bit upset can do the same when the unused operand's buffer head holds a poisoned word. The
  scaling unit's constant copies are outside the slot guard.
- `make synth` has not run to the end. `lmf_mau_top` has not been timed with the two-stage lane and
  the field copies (its last figure, -5,892.5 ps, predates both). Its copy registers (`cnst_copy_reg`
  and the arrays of `lmf_mau_copies`) are written as arrays. Synthesis folded such an array into one register
  for the constant copies, and the others have not been synthesized; generate blocks marked `keep`,
  as the scaling unit uses, keep them apart. `lmf_ntt_top` has not been synthesized at full
  size: its write buffer and gather rows are 491,520 flops that should become leaves per 32 lanes,
  and q, qinv, the row factors and the chunk's valid and inverse bits reach 64 to 128 leaf pins from
  one gate. `lmf_perm_top` has not been run. The scratchpad's own step cannot end in OpenSTA 3.1,
  whose first timing update grows at least with the square of the constrained ports, so it is timed
  only as a netlist inside the glue, and its `read_bank_copy_reg` drives 16 lane pins with a
  2,381 ps slew before placement. The glue step fails for the three missing unit models.
- `make pnr` passes for `lmf_host_top` only. Two attempts at `lmf_rel_top` (about 38,000 cells at 16
  lanes) were stopped in detailed routing, on a tree before its kill and counter changes. At
  `CORE_UTILIZATION` 40 and `PLACE_DENSITY` 0.60 it had 9,869 violations after the first pass, after
  6,021 s at 12.2 GB (+847.6 ps setup and +0.3 ps hold after global routing). At 30 and 0.50, set in
  the environment and not in `syn/config.mk`, global routing took 12 s instead of 1,300 s (+860.3 ps
  setup and +0.6 ps hold), and the router had 9,139 violations after its first pass and 6,838 at 30 %
  of its second when it was stopped at 13.4 GB to free memory for the tests, about 70 minutes in. The other units are over 40,000 cells at 16 lanes and
  have not been laid out, so `make pnr` with its default `PNR_BLOCKS` fails. Netlist simulation
  covers the host and reliability units only, not the whole `lmf_top` netlist. The block is not
  released.
- `make coverage` reports 51 of 238 cover points that no test hits as known misses (`dv/coverage/known_misses.tsv`):
  control-RAM double errors at the top, DMA and streamer reissues, residue errors inside the NTT
  unit's radix-2 butterflies, two same-cycle completions of the DMA and streamer operation tables, a
  key request that waits, and 16 queues that never fill or never drain.
- `make formal` proves the page pool only to 10 cycles, and not ownership through the handle and
  version tables, a cycle bound from a kill to every acknowledge, the bank arbiters, or the return of a
  killed context's bursts.
- The BFV multiply over L primes is a run of about 4L + 20 descriptors, because a sequence has three
  loops. The block does not check t below every prime of Q or the auxiliary base's condition
  B > t N L^2 Q + L, and breaking them gives a product that does not decrypt, with no fault. A
  parameter block one prime short faults only at the first operation on the missing prime. Sequence 23
  does not check q1 q2 > N q0 + 2. Only L = 2 and 3 have run through the block.
- Key switching with sequences 0 to 2 and 16 to 21 needs k = alpha and a key made for exactly L.
  Sequences 25 to 27 use one key at every level for alpha = k = 2 only, and another alpha or k with
  k > alpha needs its own sequence. The block does not check the level's dnum against the bound.
  dnum is at most 6, and the conversion table of whole constant limbs dominates key traffic when dnum
  is small.
- Sequence 24 (the whole packing tree) takes gadget levels 3 and 2 to 64 samples, a power of two,
  neither of which the block checks, and it leaves ciphertexts 1 to n - 1 mapped. The step sequences
  11 and 15 run on prime 0 only.
- `top_keyswitch_levels_65536` was stopped by the one-hour limit of `make top-target` on a host
  loaded with other jobs, and has no figure on this tree. The 256-lane harness leaves out the upset
  injector (`LMF_TOP_NO_CAMPAIGN`), because Verilator 5.052 fails on the hierarchical references of
  a module that nothing instantiates once a template module it reaches is elaborated with its
  default parameters. Only the campaign tests' own 16-lane build carries the injector.
- At 16 lanes the 65,536-point round trip and NTT-based product run in the NTT unit's own testbench
  (`ntt_large`, in place, because 2,048 pages hold two such limbs at 16 lanes), and through `lmf_top`
  only at 256 lanes under `make top-target`.
- `lmf_sb_top`, `lmf_mmu_xlt` (638 lines of logic) and `lmf_mmu_ctl` (781 lines) are above 600
  lines, and `lmf_top` has over 1,000 lines, nearly all port connections.
- The arithmetic unit's broadcast word fetch is not part of its bank spreading, so a fetch can stall
  another of its streams for a cycle. Its `fire` signal still drives every lane's valid from one gate.
- The Murphi model of the memory manager's control pipeline stops at 2 pages, 3 version numbers and 3
  micro-operations, and leaves out operand limbs, failed binds and the queue credits. The twiddle slot
  model has one-beat tables, so it never drops a half-landed fill and does not exercise the
  per-context release counts. The control pipeline model has one lane, while the RTL has a bind lane
  and a release lane. `make model` was not run on this tree.
- The tests from a random initial state (`top_rand_init_*`, Verilator's `+verilator+rand+reset+2` on
  fixed seeds) cover reset, the registers and the mixed stream only.
- `.ci/run` took 8,663 CPU s on this tree (7,004 of them in `make test`) and 27 minutes on eight
  cores, so on two cores it would take at least 72 minutes, against the 60 that CI has there and the
  ten aimed at. It was not run on two cores. `top_bfv_mul_depth2_4096` alone simulates for about
  1,100 CPU s, close to the 20 minutes that a Verilator run had before the runner's limit for
  top-level runs was raised to an hour. The FIFO and skid checkers bound at the top add about 12 %
  to a top-level simulation (`top_bfv_mul_limits_1024`: 169.9 against 151.8 CPU s built without
  them, on the same host at the same time). That was measured on a host loaded beside it, and the
  coverage instrumentation still adds about 60 % to every top-level simulation.
- The memory manager allocates about one page-list block every 4 cycles (about 2 pages per cycle),
  above what the units can fill but below one block per cycle.
- The DMA load rate is held to 96 % of one beat per cycle rather than 97 %, because two cycles pass
  between a burst's last beat and the next address on its ID.
- The five directed memory manager testbenches each carry a copy of the same harness.
