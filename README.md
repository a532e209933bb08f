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
- 16 contexts with descriptor rings in host memory, admission in arrival order against per-context page
  quotas, parameter blocks, completion records, per-context host address windows and one interrupt.
- A command expander with a loadable sequence store (three nested loops, base-plus-stride operands) that
  ships microcode for the TFHE external product.
- A 32-entry scoreboard that binds operands at dispatch, issues up to three micro-operations per cycle and
  reissues a micro-operation once after a residue failure, with its sources still held.
- A memory manager with versions, page-list blocks, eight interleaved free FIFOs, reference counts and
  reservations.
- A banked scratchpad of LANES x 4 single-port banks with SECDED, poison, a write-port residue recheck, a
  patrol scrubber and zeroing after reset.
- Execution units: modular arithmetic (add, subtract, negate, Montgomery multiply, scalar multiply,
  multiply-accumulate, base conversion), NTT (constant-geometry radix-4 and radix-2 passes, forward and
  inverse), permutation (automorphisms in both forms, monomial multiplication, sample extraction),
  scaling and decomposition (rounded division, quotient and remainder, signed gadget decomposition), data
  DMA, and the key and twiddle streamer with tagged twiddle slots.
- A reliability unit with the context-kill sequencer, per-job watchdogs, per-unit fault counters and an
  error log.

The specification is in `doc/interface.rst` (ports, registers, descriptors, tables, micro-operations) and
`doc/units.rst` (ports between units). `doc/architecture.rst` describes the microarchitecture,
`doc/protocol_model.rst` the Murphi models of the scoreboard and memory manager, `doc/design_review.rst`
the review findings and `doc/verification.rst` the test plan. The software register header is
`sw/lmf_regs.h`, and `sw/seqasm.py` assembles microcode such as `sw/microcode/ext_product.seq`.

## Running the checks

The test command is `bash .ci/run`. It installs NumPy and galois with pip, then runs `make lint`, `make
test` and `make elab` and ends with `N passed, N failed`.

| command | what it runs | in CI |
| --- | --- | --- |
| `make test` | every test in `dv/unit` and `dv/top`, in Verilator 5.052 and Icarus 13 | yes |
| `make lint` | Verilator `-Wall` and slang on every shipped build | yes |
| `make elab` | Yosys reads every build and fails on latches, loops, undriven or multiply driven nets | yes |
| `make model` | the two Murphi models under Rumur (apt package `rumur`) | no |
| `make synth-unit` | ASAP7 slow-corner synthesis and timing of the multiplier lane, the radix-4 butterfly and a scratchpad slice | no |

The tools are expected on the machine: Verilator, Icarus Verilog, slang, Yosys with `read_slang`,
OpenSTA, and the ASAP7 platform of the OpenROAD flow scripts under `$FLOW_HOME`.

## Measured results

Each figure below was printed by the test or target named beside it. The design targets are those of
the requirements.

| figure | measured | target | measured by |
| --- | --- | --- | --- |
| 65,536-point forward NTT of a resident limb, 256 lanes, cold twiddle table | 4,669 cycles | 4,800 | `make test` (`dv/unit/ntt_target`) |
| the same with the table prefetched | 4,201 cycles | 4,800 | `make test` (`dv/unit/ntt_target`) |
| element-wise product of two resident 65,536-word limbs, issue to completion | 279 cycles | 284 (90 % of peak) | `make test` (`dv/unit/mau_target`) |
| 65,536-word limb load, 512 cycles of memory latency, ring traffic running | 4,096 beats in 4,829 cycles | none | `make test` (`dv/unit/dma_rate`) |
| pages of a killed context returned, others allocating | 1,984 pages in 368 cycles | 5,000 cycles | `make test` (`dv/unit/mmu_release`) |
| single-bit upsets in every register of the multiplier lane | 2,872 injected, 0 silent | 0 silent | `make test` (`dv/unit/modmul`) |
| protocol models | 519,614 and 835,128 states, no error | no error | `make model` |

Slow-corner timing of the units that set the clock, ASAP7, 2.5 ns, after synthesis and before placement
(`make synth-unit`):

| unit | worst setup slack | cells | cell area |
| --- | --- | --- | --- |
| `lmf_modmul_lane` | +319.8 ps | 15,205 | 2,177.4 um2 |
| `lmf_bfly_r4` | +263.9 ps | 80,240 | 12,046.6 um2 |
| `lmf_spm_slice` (with one `fakeram7_2048x39`) | +713.3 ps | 876 | 129.9 um2 |

The unit target figures were measured at the unit level against models of the neighbouring units, not
through `lmf_top`. The top-level versions of the two target tests have not passed yet (see the known
issues).

## Known issues

Tests listed in `dv/known_failing.txt` run in `make test` and are reported as KNOWN without failing it.

- The TFHE external product does not yet run end to end through `lmf_top` with a correctly declared
  peak: `top_ext_product_1024`, `top_ext_product_2048` and `top_perm_raw` end with a quota fault. A
  writer that does not fit the reservation while an older operation of its context is still running
  faults the context instead of waiting. With every job declaring its whole quota, the 1,024-point
  external product and the raw permutation operations match the model bit for bit (see the
  verification note).
- `top_twiddle_rewrite` gets no completion record for the same reason, and `top_free_hazard` fails
  because the data master does not always take read data or write responses when offered.
- `top_regs` passes at the top level. `top_abort`, `top_addr_window` and `top_reset` passed in a
  Verilator run against the integrated `lmf_top` but no full `make test` run has reached them yet, and
  `top_target_ntt` and `top_target_mul` (256 lanes) have not yet completed against `lmf_top`.
- The fault campaign of 2,000 upsets during a mixed CKKS and TFHE job stream, and the containment test of
  a faulted context's pages freed within 5,000 cycles with other contexts running, are not built.
- Only the TFHE external product has microcode. The other eleven procedure commands have empty
  directory entries and fault with the opcode code.
- `make coverage`, `make formal`, `make synth` (full size) and `make pnr` do not exist yet.
- Mutation testing is not part of CI because every mutant is a full Verilator build. Of 29 rows, 5 have
  not been run (three NTT rows whose builds did not finish, two permutation rows whose lines moved), and
  three survivors have no killing test yet: m01 (streamer counter reset value, probably equivalent, not
  proved), m05 (context queue index reset value) and m19 (memory manager fault context inverted). Row
  m11 is waived as equivalent because the changed padding is truncated away.
- CI takes far longer than the ten-minute aim, mostly Verilator builds of the NTT, memory manager and
  top-level tests, and lint of `lmf_top` at full size.
- Icarus runs shorter lists than Verilator for the NTT, arithmetic, scaling and permutation units, and
  the top-level tests run in Verilator only, because Icarus simulates the wide datapaths too slowly.
- A binding failure always reports the parameter fault code, also for an unmapped source, because the
  bind error port is one bit.
- The memory manager allocates about one page-list block every 4 cycles (about 2 pages per cycle),
  above what the units can fill but below one block per cycle. Its clean-context check does not wait
  for retires still queued inside it. The protocol models' counterexamples `mmu_cex_commit_after_sweep`
  and `mmu_cex_latest_bypass` have no directed test yet.
- The streamer's twiddle release carries no context, so a slot stays bound to both contexts until its
  count reaches zero. The only effect is that such a fill completes instead of being discarded.
- The poison bit on the scratchpad ports and the per-operation constants inside the arithmetic units
  carry no check of their own.
- The reliability unit kills one context at a time, so the time to free pages when many contexts fault
  together has not been measured.
- The NTT is tested at 65,536 points only at 256 lanes, and the NTT-based product against the
  schoolbook product only up to 16,384 points.
- The DMA load rate is held to 96 % of one beat per cycle rather than 97 %, because two cycles pass
  between a burst's last beat and the next address on its ID.
