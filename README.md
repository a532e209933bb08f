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
  with 32 data bursts and 4 ring bursts in flight, and a read-only 512-bit key master with 32 bursts.
  Both masters take read data and write responses in the cycle they are offered.
- 16 contexts with descriptor rings in host memory, admission in arrival order against per-context page
  quotas, parameter blocks, completion records, per-context host address windows and one interrupt.
- A command expander with a loadable sequence store (three nested loops, base-plus-stride operands). The
  shipped microcode covers these procedure commands, each run through `lmf_top` against the model:

  | scheme | commands | top-level tests |
  | --- | --- | --- |
  | TFHE | `EXT_PRODUCT`, `CMUX`, `SAMPLE_EXTRACT` | `top_ext_product_*`, `top_cmux_*`, `top_sample_extract_*` (N = 1,024 and 2,048) |
  | CKKS | `RESCALE`, `MOD_LOWER` (level drop), `MOD_RAISE`, `KEYSWITCH` (hybrid RNS, one prime per digit, special prime P), `CMULT` with relinearization, `ROTATE` | `top_rescale_*`, `top_mod_lower_*`, `top_mod_raise_*`, `top_keyswitch_*`, `top_cmult_*`, `top_rotate_*` (N = 1,024 and 4,096) |
  | BFV | modulus switching with rounding (`MOD_LOWER`, sequence 14) | `top_bfv_mod_switch_*` |

  `KEYSWITCH`, `CMULT` and `ROTATE` end before the division by P, which software issues as a `RESCALE`.
- A 32-entry scoreboard that binds operands at dispatch, issues up to three micro-operations per cycle and
  reissues a micro-operation once after a residue failure, with its sources still held.
- A memory manager with versions, page-list blocks, eight interleaved free FIFOs, reference counts and
  reservations. A kill is acknowledged only after every retire of the context has been applied.
- A banked scratchpad of LANES x 4 single-port banks with SECDED, poison, a write-port residue recheck, a
  patrol scrubber and zeroing after reset.
- Execution units: modular arithmetic (add, subtract, negate, Montgomery multiply, scalar multiply,
  multiply-accumulate, base conversion), NTT (constant-geometry radix-4 and radix-2 passes, forward and
  inverse), permutation (automorphisms in both forms, monomial multiplication, sample extraction),
  scaling and decomposition (rounded division, quotient and remainder, signed gadget decomposition), data
  DMA, and the key and twiddle streamer with tagged twiddle slots released per context.
- Residues modulo 127 on every word from SECDED decoder to SECDED encoder, and also on the per-operation
  constants (q, the Montgomery and Barrett constants, scalar and immediate operands, twiddle words) from
  the decoder of the RAM that holds them to the unit that applies them. A poisoned word leaves the
  scratchpad with a residue one off its data, so a lost poison bit fails the next check.
- A reliability unit with the context-kill sequencer, per-job watchdogs, per-unit fault counters and an
  error log. Fault codes are listed in the interface specification, including a code of its own for a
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
test`, `make elab` and `make mutants` and ends with `N passed, N failed`.

| command | what it runs | in CI |
| --- | --- | --- |
| `make test` | every test in `dv/unit` and `dv/top` in Verilator 5.052, and in Icarus 13 where the test's `sims` file lists it (most unit tests, `top_regs`, `top_reset`) | yes |
| `make lint` | Verilator `-Wall` and slang on every shipped build, `lmf_top` at full size | yes |
| `make elab` | Yosys reads every build and fails on latches, loops, undriven or multiply driven nets | yes |
| `make mutants` | the 30 rows of `dv/mutants.tsv`, each a deliberate one-line RTL bug applied to a copy, against its unit test in Icarus | yes |
| `make mutants-proof` | equivalence proofs (eqy, SymbiYosys) of the mutants that no test can kill | no |
| `make top-target` | the two 256-lane top-level target tests | no |
| `make model` | the two Murphi models under Rumur (apt package `rumur`) | no |
| `make synth-unit` | ASAP7 slow-corner synthesis and timing of the multiplier lane, the radix-4 butterfly and a scratchpad slice | no |
| `make synth` | full-size hierarchical synthesis and unit-by-unit timing (see the known issues) | no |

Top-level tests share one Verilator build of the harness for each size and choose the test at run time
(`+test`, `+casedir`). The tools are expected on the machine: Verilator, Icarus Verilog, slang, Yosys with
`read_slang`, SymbiYosys and eqy, OpenSTA, and the ASAP7 platform of the OpenROAD flow scripts under
`$FLOW_HOME`.

## Measured results

Each figure below was printed by the test or target named beside it. The design targets are those of
the requirements.

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| 65,536-point forward NTT of a resident limb through `lmf_top`, 256 lanes, cold twiddle table | 4,692 cycles | 4,800 | `make top-target` (`dv/top/top_target_ntt`) |
| the same with the table prefetched | 4,719 cycles | 4,800 | `make top-target` (`dv/top/top_target_ntt`) |
| the NTT unit alone, cold and prefetched | 4,669 and 4,201 cycles | 4,800 | `make test` (`dv/unit/ntt_target`) |
| element-wise product of two resident 65,536-word limbs through `lmf_top`, job with the product less job without | 296 cycles | 284 (90 % of peak) | `make top-target` (`dv/top/top_target_mul`) |
| the arithmetic unit alone, issue to completion | 279 cycles | 284 | `make test` (`dv/unit/mau_target`) |
| pages of a faulted context holding 1,904 of 2,048 pages back in use, from the abort to the admission of a job needing them, two other contexts running | 277 cycles | 5,000 | `make test` (`dv/top/top_contain_release`) |
| other contexts' work across a fault, fault-free and with the fault | 13,475 and 13,177 cycles | at most 1 % more | `make test` (`dv/top/top_contain_throughput`) |
| 65,536-word limb load, 512 cycles of memory latency, ring traffic running | 4,096 beats in 4,829 cycles | none | `make test` (`dv/unit/dma_rate`) |
| pages of a killed context returned in the memory manager, others allocating | 1,984 pages in 368 cycles | 5,000 cycles | `make test` (`dv/unit/mmu_release`) |
| single-bit upsets in every register of the multiplier lane (Verilator) | 2,872 injected, 0 silent | 0 silent | `make test` (`dv/unit/modmul`) |
| single-bit upsets in the modular adder and subtractor | 3,376 injected, 0 silent | 0 silent | `make test` (`dv/unit/modadd`) |
| mutants | 26 killed, 3 proved equivalent, 1 waived, 0 survived | 30 rows, at most 2 waived | `make mutants`, `make mutants-proof` |
| protocol models | 519,614 and 835,128 states, no error | no error | `make model` |
| CI, `bash .ci/run` on six cores (`taskset -c 2-7`, `JOBS=6`) | lint 217 s, test 887 s, elab 415 s, mutants 378 s: 32 minutes | ten minutes (aim) | `.ci/run` |

Slow-corner timing at 2.5 ns, ASAP7, after synthesis and before placement, each unit synthesized flat
at full size from its own file list (`syn/synth_unit.sh`, as `make synth-unit` runs it):

| unit | worst setup slack | cells | cell area |
| --- | --- | --- | --- |
| `lmf_modmul_lane` | +319.8 ps | 15,205 | 2,177.4 um2 |
| `lmf_bfly_r4` | +263.9 ps | 80,240 | 12,046.6 um2 |
| `lmf_spm_slice` (with one `fakeram7_2048x39`) | +713.3 ps | 876 | 129.9 um2 |
| `lmf_host_top` | +1,564.3 ps | 1,007 | 152.2 um2 |
| `lmf_ctx_top` | +151.8 ps | 88,292 | 12,313.5 um2 |
| `lmf_cmd_top` | +111.9 ps | 66,743 | 9,381.6 um2 |
| `lmf_mmu_top` | -21.1 ps | 88,603 | 11,462.5 um2 |
| `lmf_dma_top` | +221.1 ps | 193,224 | 28,380.2 um2 |
| `lmf_key_top` | +225.2 ps | 134,959 | 19,380.9 um2 |
| `lmf_rel_top` | +1,189.0 ps | 34,274 | 4,901.1 um2 |

The control units were timed before the last changes to the memory manager, the streamer, the expander
and the DMA, whose slack has not been measured again at full size.

## Known issues

Tests listed in `dv/known_failing.txt` run in `make test` and are reported as KNOWN without failing it.

- `BLIND_ROTATE` and `LWE_KEYSWITCH` ship as microcode but need the micro-operations `MONO_INDIRECT`,
  `MONO_SUB_INDIRECT` and `MAC_BROADCAST`, which the interface specification describes as proposals and
  the block does not implement. Both commands end with an `LMF_FAULT_OPCODE` record
  (`top_blind_rotate_*`, `top_lwe_keyswitch_*`). `PACK` has no microcode, and the bootstrap has not run.
- Key switching takes one prime per digit (no `dnum` of 1), and has been run at N = 1,024 and 4,096
  only, with 2 primes plus P at 4,096. The BFV multiply, the chained CKKS job followed by a job of
  another degree, and key switching at N = 2,048 have no test yet.
- The element-wise product measures 296 cycles through `lmf_top` against 284 (`top_target_mul`). The
  figure includes the expansion and issue of the MUL descriptor, since no issue-to-retire point is
  measured yet. The 256-lane top-level target tests run outside CI, because their build takes most of an
  hour.
- The 2,000-upset fault campaign through `lmf_top` is not built. Upsets are forced in unit tests, and at
  the top only at unit boundaries (completion status, a write-port data bit, the poison bit).
- The page release test could only run two other contexts beside a faulted context holding 1,904 pages,
  not 15, because the other TFHE commands need at least 192 pages. In its fault-free run the faulted
  context still runs its work, so the throughput comparison leans in the design's favour.
- `make synth` has not completed at full size: Yosys spent more than 25 minutes in the `check` step of
  `synth` on the whole hierarchy. The five datapath units and the glue of `lmf_top` have not been timed
  at full size. `lmf_mmu_top` misses 2.5 ns by 21 ps before placement on the unbuffered read address of
  the reference count RAM (see the synthesis note).
- `lmf_mmu_xlt`, `lmf_sb_top`, `lmf_scale_top` and `lmf_mmu_ctl` are still above 600 lines of logic.
- Slang rejects `lmf_dma_store` at 16 lanes (a shift by the full width of the staging register). Lint
  runs every unit at full size, where it passes.
- Some upsets have no check: the immediate descriptor word before the expander's sum, the gadget word,
  the scaling unit's setup registers for one cycle each, addresses, strides, permutation exponents and
  sample indices. An upset that sets poison on a good word faults the context instead of retrying.
- After the first doorbell that follows reset, the data master stays quiet for about 4,000 cycles before
  the first job's load, although `INIT_DONE` is set after about 260 cycles at 256 pages.
- The memory manager's clean-context check, the reservation hold in the first cycle of a kill and the
  streamer's per-context twiddle release are not in the Murphi models.
- Only the top-level tests `top_regs` and `top_reset` run in Icarus, because Icarus simulates the block
  at about 40 cycles a second.
- CI takes about 32 minutes on six cores, three times the ten-minute aim. On two cores (`taskset -c
  0,1`, `JOBS=2`) lint, test and elab took 222 s, 2,307 s and 515 s, 51 minutes before the mutants,
  so the whole run is over an hour there. Most of the time goes to the four shared top-level builds,
  the two Icarus top-level runs and the 256-lane unit tests.
- `make coverage`, `make formal` and `make pnr` do not exist yet.
- The NTT is tested at 65,536 points only at 256 lanes, and the NTT-based product against the
  schoolbook product only up to 16,384 points.
- The memory manager allocates about one page-list block every 4 cycles (about 2 pages per cycle),
  above what the units can fill but below one block per cycle.
- The reliability unit kills one context at a time, so the time to free pages when many contexts fault
  together has not been measured.
- The DMA load rate is held to 96 % of one beat per cycle rather than 97 %, because two cycles pass
  between a burst's last beat and the next address on its ID.
- The five directed memory manager testbenches each carry a copy of the same harness.
