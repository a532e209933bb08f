Top-level verification
======================

The top-level tests drive ``lmf_top`` only through its ports, as software and host memory would. Each
test builds its host memory, descriptor rings, parameter blocks, twiddle tables, key limbs and
microcode image with the reference model, together with a script of host actions and the memory image
that the block must leave behind. A common harness runs the script against the design and compares
every completion record and every result beat with the model. The tests and the model were written
from the interface specification without reading the RTL. Where they disagree with the design, the
specification decides which is fixed.

Reference model
---------------

The model is the Python package ``dv/model/lmfmodel`` on NumPy and galois. It executes jobs at the
level of micro-operations, one at a time in ring order, and the block must produce the same host
memory whatever order it issues them in.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``arith``, ``poly``, ``primes``
     - Montgomery arithmetic, reference NTT, automorphisms, monomial products, sample extraction,
       NTT-friendly primes and roots
   * - ``twiddle``
     - the compact twiddle tables of the NTT section for any lane count, and the constant-geometry
       forward and inverse passes computed from a table
   * - ``scale``
     - signed gadget decomposition, rounded division and quotient with remainder
   * - ``command``
     - descriptors, parameter blocks, the sequence store expander with its loops and operand
       expressions, the expansion checks and their fault codes, the micro-operation executor, the
       declared-peak count and completion records
   * - ``bench``
     - the address map of the top-level bench, context programming, rings, records, scripts and
       expected images
   * - ``tfhe``
     - RLWE encryption and RGSW key rows for the external product, CMUX and blind rotation

The transforms read their twiddles from the table in key memory at the address the parameter block
names, exactly as the block does. A job therefore uses whatever table is in memory when it runs, which
is what the twiddle rewrite test depends on. Procedure commands are expanded from the image that
``sw/seqasm.py`` assembles from ``sw/microcode``, through the directory, header and entry words, so
the shipped microcode is tested as shipped. The declared peak of every job is the model's count of
mapped pages plus the destination and scratch pages of each operation, run one at a time.

The model is checked by ``python3 dv/model/selftest.py`` before it is trusted:

- the table lengths of every degree at 16, 64 and 256 lanes equal the table in the NTT section;
- transforms computed from the tables through the four wirings equal the reference NTT, and the
  reference NTT equals direct evaluation and the schoolbook negacyclic product;
- decomposition digits stay in ``[-B/2, B/2)`` and rebuild the rounded word;
- the expanded external product matches the operation table of the sequence store section for one
  to four levels, and five levels fault with ``LMF_FAULT_PARAM`` before the transform;
- the external product of an RLWE encryption with an RGSW key decrypts to the expected message;
- ``CMUX``, ``SAMPLE_EXTRACT``, ``BLIND_ROTATE`` and ``LWE_KEYSWITCH`` expand to the operation tables
  of their sections, ``MONO_SUB_INDIRECT`` takes its exponent from the named word modulo 2N, and
  ``MAC_BROADCAST`` multiplies every lane by the named word.

Each top-level test of a TFHE command also decrypts the model's result before the block is held to
it.

Arithmetic that the interface specification does not yet give is taken from the opcode comments of
the shared definitions and may change with it: ``EXTRACT`` writes the mask of sample ``IMM`` of
``SRC0`` (word ``j`` is ``a[IMM - j]`` for ``j <= IMM`` and ``-a[N + IMM - j]`` otherwise),
``AUTO_EVAL`` and ``AUTO_COEF`` map ``X`` to ``X^IMM``, ``MONO`` multiplies by ``X^IMM`` with
``IMM`` below ``2N``, ``RDIV`` returns ``floor((x IMM + floor(q/2)) / q)`` and ``QREM`` the quotient
and remainder of ``x IMM`` by ``q``.

Testbench
---------

``dv/top/common/lmf_top_harness.sv`` holds ``lmf_top`` with its ``LANES`` and ``PAGES`` parameters,
the AXI4-Lite host model, the data memory model, the key store model, the bus monitors, a cycle
watchdog and the script interpreter. A test's top module instantiates the harness with its sizes and
calls ``run``. Every bus model shares ``rst_n`` with the block. The checker ``lmf_top_chk`` is bound
to ``lmf_top`` under Verilator.

.. list-table:: Host address map
   :header-rows: 1

   * - range
     - contents
   * - 0x1_4000_0000, 64 KB
     - descriptor rings, 4 KB per context
   * - 0x1_4001_0000, 64 KB
     - completion rings, 1 KB per context
   * - 0x1_4002_0000, 128 KB
     - parameter blocks, one per 4 KB
   * - 0x1_4004_0000
     - input limbs
   * - 0x1_4020_0000 to 0x1_4040_0000
     - output limbs, the default write window
   * - 0x1_4040_0000, 1 MB
     - key store: twiddle tables and key limbs

Host addresses use bit 32, so every ``_HI`` register is exercised. The default read window covers the
data memory and the key store.

The script is one command per line. Addresses, data and masks are hexadecimal, counts and cycles
decimal.

.. list-table:: Script commands
   :header-rows: 1

   * - command
     - action
   * - ``load data|key FILE``
     - ``$readmemh`` into a memory model, used for the initial images and for rewrites between jobs
   * - ``seqstore FILE``
     - writes the assembled microcode through the register window
   * - ``write``, ``read``, ``poll``
     - register write, read with expected value and mask, read until a value appears
   * - ``doorbell CTX TAIL``
     - writes ``RING_TAIL`` and notes the cycle in which the write takes effect
   * - ``record ADDR PHASE TIMEOUT VALUE MASK``
     - waits for the phase bit of a completion slot and checks the record under its mask
   * - ``compare FILE``
     - checks every beat listed in an expected image against data memory
   * - ``measure``, ``figure``
     - doorbell-to-record cycle counts and their differences against a limit
   * - ``guard``, ``guard_check``
     - counts data-master bursts that touch a range
   * - ``record_guard LO HI``
     - a record written into the range must find no write burst open, and restarts the guard count
   * - ``reset CYCLES [ADDR VALUE MASK]``
     - reset of the block and the bus models, optionally with a register read presented in the first
       cycle after it
   * - ``latency``, ``pressure``
     - random latency and ready or valid percentages of a memory model
   * - ``idle``, ``quiet``, ``wait_writes``, ``wait``, ``initdone``, ``irq``
     - waits and checks on bus activity, ``STATUS.INIT_DONE`` and the interrupt pin

Records are checked in every word except the cycle count. Fault records are also not checked in their
descriptor count and ring index, because the specification leaves open how far a faulting job got.

Checker
-------

``dv/sva/lmf_top_chk.sv`` asserts the following on the ports of ``lmf_top``.

- No ready or valid output and no ``irq`` while ``rst_n`` is low. The check starts at the second edge
  of a reset, because a synchronous reset reaches the output registers at the first.
- On the register port and both masters, every valid is held until its ready with a stable payload.
  Register responses are always OKAY and answer a request each.
- Every burst is INCR with 64-byte beats, ``axlen`` at most 15, ``axcache`` 3, ``axprot`` 0, a
  64-byte aligned address and no 4 KB crossing. Write strobes are all ones.
- Data master IDs are 0 to 35 and key master IDs 0 to 31. An ID names one burst in flight, from its
  address to its last read beat or write response, across both channels of the data master. At most
  32 data and 4 ring bursts and 32 key bursts are in flight.
- ``WLAST`` is on beat ``AWLEN + 1`` of each write burst, in address order, also when data leads the
  address.
- Read data and write responses are taken in the cycle they are offered.

The memory models check the same burst rules from their side and count protocol errors into the test
result, so a test run under Icarus still checks the bus.

Target measurements
-------------------

The targets are stated from the dispatch of the micro-operation, which is not visible at the ports.
We measure from the cycle in which a doorbell write takes effect to the address handshake of the job's
completion record, and subtract the same time for a job that differs only by the operation measured:

- the limb is loaded by a first doorbell, and the bench waits until the data memory has been quiet for
  200 cycles, so the limb is resident;
- a second doorbell rings for the operations and JOB_END;
- memory latencies are fixed (data 200 cycles, key 400 cycles), so descriptor fetch, expansion,
  JOB_END and the record write cancel out.

The cold NTT figure is the job with one transform less the job with none, with ``TW_INVAL`` written
first. The prefetched figure is the job with two dependent in-place transforms less the job with one,
so the second transform finds its table in a slot. The product figure is the job with one ``MUL``
less the job with none. Each figure still contains one expansion (at least 8 cycles) that the targets
do not count, so the measurement is conservative. The figures are printed as ``figure`` lines.

Tests
-----

Top-level tests run at 16 lanes, apart from the two target tests at 256 lanes. Each test directory
follows the common test convention.

.. list-table::
   :header-rows: 1

   * - test
     - LANES, PAGES
     - checks
     - simulators
   * - ``top_regs``
     - 16, 256
     - a read presented in the first cycle after reset and taken at the edge that ends it,
       ``INIT_DONE`` within ``PAGES`` + 100 cycles,
       reset value of every register of every context, field widths and masks, ignored writes to
       read-only and unused addresses, ring size limits, the directory field mask, sequence store
       words
     - Verilator
   * - ``top_ext_product_1024``
     - 16, 512
     - one job: LOAD of an RLWE ciphertext, EXT_PRODUCT through the shipped microcode with l = 3 and
       the output in place, STORE, JOB_END; random latency and backpressure on both masters; stored
       ciphertext, record, context status, ``IRQ_STATUS`` and the ``irq`` pin
     - Verilator
   * - ``top_ext_product_2048``
     - 16, 512
     - the same at N = 2,048 with l = 2 and a separate output run, at 448 of 512 pages
     - Verilator
   * - ``top_cmux_1024``, ``top_cmux_2048``
     - 16, 512
     - one job at N = 1,024 (l = 3) and 2,048 (l = 2): LOAD of d0 and d1, ``CMUX`` with a selector
       of 1 into a new run, with a selector of 0 in place of d0 and with a selector of 1 in place of
       d1, each STOREd; all three outputs, and each decrypts in the model to the message it selects.
       The 2,048-point job declares all 512 pages.
     - Verilator
   * - ``top_sample_extract_1024``, ``top_sample_extract_2048``
     - 16, 512
     - ``SAMPLE_EXTRACT`` of samples 0 to 2 and of N - 2 and N - 1 in two commands: every mask and
       both body limbs, each sample decrypting in the model to its message coefficient
     - Verilator
   * - ``top_blind_rotate_1024``, ``top_blind_rotate_2048``
     - 16, 512
     - LOAD of an accumulator and an LWE mask, ``RDIV`` of the mask to modulus 2N, ``BLIND_ROTATE``
       of indices 5 to 7 (l = 3) and 2,046 and 2,047 (l = 2), STORE. The model's accumulator
       decrypts to the test polynomial times X^(sum of a_i s_i - b). Needs ``MONO_SUB_INDIRECT``.
     - Verilator
   * - ``top_lwe_keyswitch_1024``, ``top_lwe_keyswitch_2048``
     - 16, 512
     - LOAD of an LWE mask of dimension N and an accumulator holding the body, ``LWE_KEYSWITCH`` of
       indices 0 to 2 and N - 2 and N - 1 in two commands to n = N / 4 (l = 3 at N = 1,024, l = 2
       at N = 2,048), STORE. The model's result decrypts under the small key to the body minus the
       switched part of the inner product. Needs ``MAC_BROADCAST``.
     - Verilator
   * - ``top_sequence_fault``
     - 16, 512
     - the test's own microcode: a sequence entry that faults with ``LMF_FAULT_PARAM`` when expanded,
       right after a one-limb ``KEY_LOAD``, a two-limb ``KEY_LOAD`` and a two-limb ``LOAD``; fault
       record, ``CTX_STATUS``, error log entry and detail, fault clear, then a good job
     - Verilator
   * - ``top_perm_raw``
     - 16, 256
     - raw ``AUTO_EVAL``, ``AUTO_COEF`` (``k`` = 2N - 1 and 5), ``MONO`` (``a`` = 0, N and random),
       ``MONO_SUB`` (up to 2N - 1) and ``EXTRACT`` (first, last and random sample) at N = 1,024 and
       2,048, runs of one and two limbs
     - Verilator
   * - ``top_free_hazard``
     - 16, 256
     - FREE of a source whose reader waits behind two transforms, FREE of the destination of a
       running transform, FREE between two loads of one handle, each followed by loads that need
       every remaining page; then a job whose peak is the whole scratchpad, which is admitted only if
       no page was lost
     - Verilator
   * - ``top_twiddle_rewrite``
     - 16, 256
     - three back-to-back jobs in one context with both tables rewritten at one address between
       jobs: q1 at N = 1,024, q2 at N = 2,048, then q1 at N = 1,024 with another root, whose tag
       equals the first job's; forward, inverse and transform product
     - Verilator
   * - ``top_reset``
     - 16, 256
     - reset with loads and stores in flight and the bus models reset with the block, a read in the
       first cycle after reset, reset values, a job right after reset, no write of the interrupted
       job after reset; halt of an idle context, halt with a job running and one queued,
       ``HALTED``, ``STATUS.IDLE``, no burst while halted, resume
     - Verilator
   * - ``top_addr_window``
     - 16, 256
     - STOREs below the write window, ending one beat past it, far outside it and with a bad stride,
       and a LOAD outside the read window: each faults with ``LMF_FAULT_ADDR`` and issues no burst
       to the range; fault record, ``CTX_STATUS``, ``IRQ_STATUS``, error log entry and detail,
       ``FAULT_COUNT``, fault clear; then a STORE at the top of the window
     - Verilator
   * - ``top_abort``
     - 16, 256
     - abort after 12 of 128 store bursts have started on a slow write channel: the fault record only
       after the last write response, no burst to the output after the record, a second abort
       ignored, fault clear and a new job
     - Verilator
   * - ``top_target_ntt``
     - 256, 256
     - 65,536-point forward NTT of a resident limb, cold and prefetched, each at most 4,800 cycles,
       and the transform result
     - Verilator
   * - ``top_target_mul``
     - 256, 256
     - element-wise product of two resident 65,536-word limbs in at most 284 cycles, and the result
     - Verilator

Status
------

Every 16-lane test passes in Verilator against the integrated ``lmf_top``, apart from the tests of the
commands that need a proposed micro-operation. A build takes five to ten
minutes, and a test then runs 7,000 to 52,000 cycles in under a minute.

.. list-table::
   :header-rows: 1

   * - test
     - cycles
     - result
   * - ``top_regs``
     - 10,817
     - pass
   * - ``top_ext_product_1024``
     - 15,156
     - pass
   * - ``top_ext_product_2048``
     - 20,120
     - pass
   * - ``top_perm_raw``
     - 16,983
     - pass
   * - ``top_free_hazard``
     - 17,004
     - pass
   * - ``top_twiddle_rewrite``
     - 22,215
     - pass
   * - ``top_reset``
     - 20,882
     - pass
   * - ``top_addr_window``
     - 7,556
     - pass
   * - ``top_abort``
     - 12,110
     - pass
   * - ``top_cmux_1024``
     - 36,048
     - pass
   * - ``top_cmux_2048``
     - 51,229
     - pass
   * - ``top_sample_extract_1024``
     - 7,160
     - pass
   * - ``top_sample_extract_2048``
     - 8,401
     - pass
   * - ``top_blind_rotate_1024``, ``top_blind_rotate_2048``
     - 4,655
     - fail: ``LMF_FAULT_OPCODE`` record, because ``MONO_SUB_INDIRECT`` is not implemented
   * - ``top_lwe_keyswitch_1024``
     - 4,962
     - fail: ``LMF_FAULT_OPCODE`` record, because ``MAC_BROADCAST`` is not implemented
   * - ``top_lwe_keyswitch_2048``
     - 4,950
     - fail: ``LMF_FAULT_OPCODE`` record, because ``MAC_BROADCAST`` is not implemented
   * - ``top_sequence_fault``
     - 6,597
     - pass
   * - ``top_target_ntt``, ``top_target_mul``
     - 
     - not yet run to completion, see below

The rows from ``top_cmux_1024`` to ``top_sequence_fault`` were run from one Verilator build of the
harness at 16 lanes and 512 pages, which these tests share, with each test's case directory given by
``+casedir``.

Icarus runs the whole block at about 20 cycles a second, so every top-level test names Verilator only
in its ``sims`` file. The script interpreter and the record and image checks were also brought up in
Icarus against a port stub. The checker was brought up against a stub that issues random legal
traffic with reset in mid-traffic, and it fired on an ID out of range and on a misplaced ``WLAST``.

The following top-level tests have not landed:

- retry of an in-place NTT and an in-place multiply-accumulate with a forced residue failure and a
  younger writer of the source in flight;
- abort of a context during a twiddle fill shared with another context, and an error response on a
  shared fill;
- an uncorrectable word in a twiddle slot shared by two contexts;
- the scrubber reading pages that a load refills after they were released with poison;
- the fault campaign of 2,000 upsets on scratchpad outputs and multiplier lanes during a mixed CKKS
  and TFHE stream;
- page release within 5,000 cycles of a fault, with the other contexts' throughput measured;
- a page quota exhausted while jobs wait, quota rejection and an under-declared peak;
- several contexts at once, a follow-up JOB_BEGIN of a busy context, and twiddle tables rewritten
  across two contexts;
- error responses on data, key and ring bursts, the watchdog, and a full completion ring;
- the procedure commands other than ``EXT_PRODUCT``, ``CMUX``, ``SAMPLE_EXTRACT``, ``BLIND_ROTATE`` and
  ``LWE_KEYSWITCH``, whose microcode has not been written;
- ``BCONV``, ``RDIV``, ``QREM``, ``SADD`` and ``SMUL`` at the top level.

Upsets
------

We test the residue, range, valid-pair, parity and SECDED checks by flipping stored bits from the
testbench. The RTL has no test ports, defines or flip vectors, so the tested RTL is the shipped
RTL. An upset models a single-event upset. One stored bit is inverted once, just after a rising
edge, and the logic then runs on from the wrong value. The testbench does this with a procedural
assignment to one bit of the register by its hierarchical name, which Verilator 5.052 and Icarus 13
both run.

The correction select of each adder, subtractor and multiplier is a net. The testbench forces it to
its complement for the one rising edge that samples it, then releases it. Icarus 13 cannot force one
bit of a vector net, so only whole nets are forced. A scratchpad upset flips one or two bits of a
word in the slice RAM (the flop array or the ``fakeram7_2048x39`` model) and stays until the word is
written again. After a reset the init pass rewrites every row.

The tasks live in ``dv/upset/``, one include file per module. Each numbers the upset points of its
module in the order of the tables below (every register bit of the arithmetic modules, a few
registers on each path of the scaling lane) and flips one point, either at the next edge or once a
live word has reached the register's stage. The bound checkers of the multiplier lane, the adder,
the subtractor and both butterflies have a counter ``upsets``. The testbench increments it when it
flips a bit inside that module, and the checker then stops comparing until a full pipeline of clean
cycles has passed.

Results
~~~~~~~

An upset is detected when the unit raises its error with the word, or when the word leaves with a
residue that no longer matches, which the next consumer or the write port catches. It is masked when
every output in its window matches the model with no error. The benches leave 15 percent of cycles
empty, and a flip in an empty stage is masked. An upset is silent when a wrong word leaves without
either sign, and every silent upset fails the test.

.. list-table::
   :header-rows: 1

   * - test
     - simulator
     - upsets
     - detected (error, carried residue)
     - masked
     - silent
   * - ``modmul``, every point of the lane twice
     - Verilator
     - 2,872
     - 2,403 (2,337, 66)
     - 469
     - 0
   * - ``modmul``
     - Icarus
     - 2,872
     - 2,382 (2,312, 70)
     - 490
     - 0
   * - ``modadd``, every point of four units eight times
     - Verilator
     - 3,376
     - 2,469 (1,415, 1,054)
     - 907
     - 0
   * - ``modadd``
     - Icarus
     - 3,376
     - 2,484 (1,415, 1,069)
     - 892
     - 0
   * - ``bfly``, sampled points of the 22 units of a radix-4 butterfly
     - Verilator
     - 1,100
     - 843 (792, 51)
     - 257
     - 0
   * - ``bfly``
     - Icarus
     - 132
     - 90 (86, 4)
     - 42
     - 0

Icarus gives the same counts as the earlier build of these tests with flip vectors in the RTL. The
operand check of the lane is also tested alone: with ``b`` = 127, whose residue is 0, each of the 32
bits of the ``a`` register is flipped and every flip is detected.

The scratchpad tests (``spm``, ``spm_macro``) check every single upset for corrected data and
``spm_evt_corrected`` and every double upset for poison and a scrubber report. In Verilator ``spm``
injects 188 single and 179 double upsets. The unit tests ``mau``, ``scale`` and ``perm`` force
directed upsets on a live word (the multiplier's ``a`` register and ``T``, the adder's result, the
scaling lane's quotient estimate, reduced quotient, digit and signed digit, both subtractors of the
permutation lane) and check the residue failure and a clean reissue. ``perm`` also holds one lane of
its network stuck for 40 cycles.

Fault sites
~~~~~~~~~~~

These are the sites that a top-level fault campaign forces. Paths are given below the unit's
instance in ``lmf_top``, with ``i`` for a lane or unit index.

.. list-table::
   :header-rows: 1

   * - unit
     - instance of a checked module
     - module
   * - ``u_mau``
     - ``g_lane[i].u_lane.u_mul``
     - ``lmf_modmul_lane``
   * - ``u_mau``
     - ``g_lane[i].u_lane.u_add``
     - ``lmf_modadd``, one stage
   * - ``u_ntt``
     - ``u_core.g_unit[i].u_first.u_bfly``, ``u_core.g_unit[i].u_second.u_bfly``
     - ``lmf_bfly_r2`` with its input register and two-stage adders, holding ``u_add_first``,
       ``u_sub_first``, ``u_mul``, ``u_add_second`` and ``u_sub_second``
   * - ``u_ntt``
     - ``u_twmul.g_mul[i].u_mul``, ``u_twl.u_iota_mul``
     - ``lmf_modmul_lane``
   * - ``u_perm``
     - ``u_comb.g_lane[i].u_negate``, ``u_comb.g_lane[i].u_subtract``
     - ``lmf_modsub``, one stage
   * - ``u_scale``
     - ``g_lane[i].u_lane``
     - ``lmf_scale_lane``
   * - ``u_spm``
     - ``g_lane[i].u_lane.g_bank[b].u_slice``
     - ``lmf_spm_slice``

Registers of ``lmf_modmul_lane``, in point order. Index ranges are pipeline stages.

.. list-table::
   :header-rows: 1

   * - register or net
     - width
     - check expected to catch an upset
   * - ``a_reg``, ``a_res_reg``, ``b_reg``, ``b_res_reg``
     - 32, 7, 32, 7
     - operand check of the multiplier
   * - ``q_reg[1:8]``, ``q_res_reg[1:8]``
     - 32, 7
     - modulus check against the residue taken at the port
   * - ``qinv_reg[1:3]``
     - 32
     - low half of T + m q not zero
   * - ``ab_part_reg[0:3]``, ``res_ab_reg[2:6]``, ``t_reg[3:5]``
     - 32, 7, 64
     - residue identity of the multiplier, and the low-half check for the low bits of T
   * - ``m_low_reg``, ``m_cross_reg[0:1]``, ``m_reg``
     - 32, 16, 32
     - low-half check or residue identity
   * - ``mq_part_reg[0:3]``, ``partial_sum_reg``, ``res_mq_reg``, ``u_reg``, ``res_sum_reg``
     - 32, 65, 7, 33, 7
     - residue identity or low-half check
   * - ``select`` (net)
     - 1
     - range check of the result
   * - ``result_reg``, ``pred_res_reg``
     - 33, 7
     - result residue check and range check
   * - ``p_reg``, ``p_res_reg``
     - 32, 7
     - carried residue, checked by the next adder or the write-port recheck
   * - ``err_reg[2:9]``
     - 1
     - a set bit reports a residue failure
   * - ``meta_reg[1:9]``, ``parity_reg[1:9]``
     - ``META_WIDTH``, 1
     - meta parity
   * - ``valid_reg[1:9]``, ``shadow_reg[1:9]``
     - 1
     - valid pair compare

Registers of ``lmf_modadd`` and ``lmf_modsub``, in point order. The middle registers exist only with
two stages.

.. list-table::
   :header-rows: 1

   * - register or net
     - width
     - check expected to catch an upset
   * - ``select`` (net)
     - 1
     - range check (adder correction bit)
   * - ``g_middle.result_mid_reg``, ``g_middle.pred_res_mid_reg``, ``g_middle.q_mid_reg``
     - 33, 7, 32
     - result residue check and range check
   * - ``result_reg``, ``result_res_reg``
     - 32, 7
     - carried residue, checked by the next unit or the write-port recheck
   * - ``err_reg``
     - 1
     - a set bit reports a residue failure
   * - ``meta_reg[1:STAGES]``, ``parity_reg``
     - ``META_WIDTH``, 1
     - meta parity
   * - ``valid_reg``, ``shadow_reg``
     - 1
     - valid pair compare

The input register of ``lmf_bfly_r2`` (``g_input``) holds ``valid_reg``, ``shadow_reg``,
``parity_reg``, ``mode_reg``, ``a_reg``, ``a_res_reg``, ``b_reg``, ``b_res_reg``, ``w_reg``,
``w_res_reg``, ``q_reg``, ``qinv_reg`` and ``meta_reg``, in that point order. The data words and
their residues are caught by the residue checks of the first adder, subtractor and multiplier, the
valid pair by its compare, and the mode, q, qinv and meta fields by the input parity bit.

The scaling lane (``lmf_scale_lane``) has points in ``quot_estimate_reg[6]`` (32 bits),
``rem_reg`` (33), ``k_reg`` (13), ``reduced_reg`` (33), ``digit_reg`` (32) and ``stored_reg`` (32),
in that order. Its quotient identities, digit check and range checks catch them.

Registers after the last arithmetic check carry each word with its residue to the scratchpad, where
the write-port recheck catches an upset.

.. list-table::
   :header-rows: 1

   * - unit
     - register
     - width
     - check expected to catch an upset
   * - ``u_mau``
     - ``u_result.u_queue.g_word[i].u_slice.g_flops.entries[0:15]``, the product's phase-skew delay
     - 40
     - write-port recheck
   * - ``u_scale``
     - ``u_result.u_queue.g_word[i].u_slice.g_flops.entries[0:7]``
     - 40
     - write-port recheck
   * - ``u_ntt``
     - ``u_wbuf.g_entry[0:31].data_reg``, ``u_wbuf.out_data_reg``, the output assembly
     - 40 per lane
     - write-port recheck
   * - ``u_perm``
     - ``u_stage.front_lanes_reg``, ``u_stage.g_place[i].row_reg``, ``u_net.lanes_reg``,
       ``u_rot.lanes_reg``, the permutation network
     - 40 per lane, with the lane's tag in ``u_stage`` and ``u_net``
     - residue check of the subtractors in ``u_comb``, then the write-port recheck
   * - ``u_perm``
     - ``u_wbuf.g_entry[0:11].row_reg``
     - 40 per lane, with bank and pages
     - write-port recheck
   * - ``u_spm``
     - ``g_lane[i].u_lane.g_bank[b].u_slice.out_data_reg``
     - 40
     - operand check of the consumer, or the write-port recheck

The scratchpad word itself is held in ``g_lane[i].u_lane.g_bank[b].u_slice.u_ram`` (39 bits, in
``g_flops.memory`` below 4,096 bits and in ``g_macros.g_bank[0].g_slice[0].g_2048x39.u_macro.memory``
at full size). SECDED corrects one flipped bit and poisons the word on two.

Mutation testing
----------------

A mutant is a deliberate bug in the tests' view of the design: one RTL line is changed in a copy of
``rtl/`` and ``dv/`` under ``build/mutants/<id>/``, and the unit test that covers the line is run on
that copy. The product is never changed and carries no switch for it. The mutants are listed in
``dv/mutants.tsv``, one row each.

.. list-table::
   :header-rows: 1

   * - Column
     - Contents
   * - id
     - ``m01``, ``m02`` and so on, in draw order
   * - file, line
     - the RTL file and the line number at the time of the draw
   * - class
     - ``control`` or ``datapath``
   * - operator
     - the fault operator that was applied
   * - old, new
     - the line's code before and after, without indentation or comment
   * - test
     - the unit test directory that must kill the mutant
   * - note
     - the last result, or ``waived:`` followed by the reason a survivor is accepted

Drawing
~~~~~~~

``dv/scripts/mutants_draw.sh COUNT`` appends COUNT rows and never rewrites a row. Candidate lines are
taken from every ``rtl/<unit>/*.v`` file, including ``rtl/common/`` but not its macro models. Blank
lines, comments, declarations, ``begin``/``end`` scaffolding, loop headers, reset branches and code
under ``ifdef`` are left out, as is every line that no operator can change. A line
is counted as control logic when it names state, a handshake, a counter or pointer, a credit, an
arbiter grant, a kill or an error, and as datapath otherwise. Half of the rows are drawn from each
class with ``shuf`` on a random stream keyed by ``MUTANT_SEED`` (default ``lomami-fhe``), the class
and the first new row number, so the same table always gives the same draw. Lines already in the
table are not drawn again.

Each line gets one fault from a fixed list. The operators that apply to the line are taken in the
order below, and the row number picks one of them.

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - equality
     - ``==`` and ``!=`` exchanged
   * - logical
     - ``&&`` and ``||`` exchanged
   * - arithmetic
     - binary ``+`` and ``-`` exchanged
   * - relational
     - ``<`` to ``<=``, ``>`` to ``>=``, ``>=`` to ``>``
   * - bitwise
     - binary ``&`` and ``|`` exchanged
   * - constant
     - the lowest bit of a sized constant flipped
   * - inversion
     - an ``if`` condition negated, or the right-hand side of an assignment inverted
   * - index
     - a bit or word index raised by one

The test is the unit test named after the unit (``dv/unit/mmu`` for ``rtl/mmu``). A common module is
given its own test (``fifo``, ``modadd`` for both modular adders, ``ram`` for both RAM wrappers,
``secded``, ``res127`` and so on).

Running
~~~~~~~

``make mutants`` runs ``dv/scripts/mutants_run.sh`` on every row, ``JOBS`` at a time, in Verilator
only. Ids given on the command line restrict the run. Every named test first runs on an unmutated
copy under ``build/mutants/base/``, and a mutant is judged only against a test that passes there.
For each row the script checks that the old code is still at the recorded line, applies the change
and runs ``dv/scripts/run_test.sh`` in the copy with a wall-clock limit of ``MUTANT_TIMEOUT`` seconds
(default 600). It prints one line per mutant and the tally ``N killed, N survived, N not run``.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - killed
     - the test failed by a check, an assertion or its cycle watchdog
   * - survived
     - the test passed
   * - not run
     - the mutant did not build, hit the wall-clock limit, its line is gone, or the test fails
       without it

A build error or a wall-clock time-out says nothing about the test, so neither counts as a kill. The
script fails when a survivor is not waived, when more than two are waived, or when a mutant was not
run. A row whose mutant does not build, or whose line is gone, is removed from the table. A
replacement comes from a later draw. A unit's rows join CI in the landing where its own tests first
pass. Mutants are not yet part of ``.ci/run``.

First run
~~~~~~~~~

We drew 30 rows (m01 to m15 control, m16 to m30 datapath) and ran them with ``JOBS=8`` on the
uncommitted working tree. Row m21 (``lmf_ram_sp``, inversion of a macro width inside a constant
function) did not build and was removed, which leaves 29 rows. Every named test passed on its
unmutated copy.

.. list-table::
   :header-rows: 1

   * - Test
     - Control
     - Datapath
     - Killed
     - Survived
     - Not run
   * - mmu
     - 3
     - 3
     - 4
     - 2 (one waived)
     - 0
   * - perm
     - 3
     - 1
     - 2
     - 0
     - 2
   * - ntt
     - 3
     - 0
     - 0
     - 0
     - 3
   * - ctx
     - 2
     - 1
     - 2
     - 1
     - 0
   * - key
     - 1
     - 1
     - 1
     - 1
     - 0
   * - dma
     - 1
     - 1
     - 2
     - 0
     - 0
   * - modadd
     - 0
     - 2
     - 2
     - 0
     - 0
   * - sb, fifo
     - 1 each
     - 0
     - 2
     - 0
     - 0
   * - host, spm, bfly, modmul, secded
     - 0
     - 1 each
     - 5
     - 0
     - 0
   * - Total
     - 15
     - 14
     - 20
     - 4
     - 5

Five of the kills came from bound checker assertions and the rest from the testbenches' own checks.
The survivors are:

- m01 (``lmf_key_twid``, reset value of ``issued_reg``). ``start_fill`` clears the counter before any
  read, so the mutant is probably equivalent. It has not been proved with eqy.
- m05 (``lmf_ctx_queue``, reset value of ``consumed_reg``). The ctx test resets or clears every ring
  before it reads the consumed index. A directed check of that index straight after reset would kill
  it.
- m11 (``lmf_mmu_rsv``, width of the zero padding in the version count). It is waived as equivalent,
  because the wider operand is truncated back to ``VCOUNT_W`` bits where the sum is the same.
- m19 (``lmf_mmu_top``, ``flt_ctx`` inverted). The mmu test does not check the fault context output.

Rows m04 and m09 were not run because an uncommitted change to ``lmf_perm_gen.v`` moved their lines
during the run. They must be run again on the landed RTL, and they leave the table only if the line
is really gone. Rows m10, m12 and m15 (NTT) were not run because the run was stopped while their
Verilator builds were still compiling.

The unmutated runs took 14.5 minutes and 24 mutants reached a verdict in the next 19 minutes, on a host
shared with other builds at a load of 20 to 45. Every mutant is a full Verilator build of its unit test, and
the NTT build alone takes more than 15 minutes under that load. At this cost, the full set does not
fit into the half-hour CI budget alongside the other targets.
