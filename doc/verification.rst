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
     - RLWE encryption, RGSW key rows for the external product, CMUX and blind rotation, and the
       automorphism keys of ``PACK``
   * - ``ckks``
     - CKKS encoding through the canonical embedding, RNS encryption and decryption, rescale and
       centred lift computed directly on the integers, the rescale and raise key tables, and the
       noise bounds of fresh encryption and rescaling
   * - ``bfv``
     - BFV encryption and decryption, the multiply tables of one prime and of L primes with their
       limit checks, and the scaling of both multiplies done again on the integers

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
  ``MAC_BROADCAST`` multiplies every lane by the named word;
- ``KEYSWITCH``, ``CMULT`` and ``ROTATE`` with digits of 1, 2 and 3 primes emit the
  micro-operation counts of their sections, read the key row of the last digit for prime 0 where
  the key layout puts it, and write their output pairs over Q only;
- sequences 25 to 27 at levels 1 to 6 of one key emit nothing on a prime past the level, read the
  key rows of the level's primes and digits only and write exactly the level's output pairs, and
  ``RESCALE`` with the special primes first takes its primes from the offset in immediate 1;
- the switch with cut digits, done on the integers at levels 3 and 1 of a 3-prime key with
  alpha = 2 and k = 2 or 3, decrypts to d s^2 within a small error;
- the step ``PACK`` sequences expand to the operation tables of the packing section, l = 1 and 9
  fault with ``LMF_FAULT_PARAM``, and the packing recipe applied to phases alone leaves N times
  each phase on its coefficient and zero elsewhere;
- ``SEQ`` 24 for 2 and 8 samples at N = 1,024 and 32 at N = 2,048 emits one merge for every level
  and r below max(1, n / 2^k), with the exponents, key rows and cleared ciphertext of its table;
- for the BFV multiply over L = 2 and 3 primes at N = 1,024, the fast conversion of the largest
  digits stays below L Q, the lift is congruent to every residue, the scaled product of random and
  of the largest lifts lies 0 to L - 1 below round(t d / Q), and the limit check refuses t = 65,537
  at L = 3 and N = 4,096.

Each top-level test of a TFHE command also decrypts the model's result before the block is held to
it. Each test of a CKKS command first checks the model's result against the same operation done
directly on the integers (round(c / q) of the CRT value for a rescale, the centred lift for a raise),
then decrypts and decodes it. The slot error must stay below a bound built from the fresh-encryption
and rescaling bounds of the CKKS paper (Cheon, Kim, Kim and Song, "Homomorphic Encryption for
Arithmetic of Approximate Numbers", 2017), divided by the scale.

The key switching tests check the model's result on the integers in three ways:

- The switch is done again from the definition. The residues of d are CRT-reconstructed per digit,
  each digit is extended as the integer sum of y_i D_j / q_i (which must be the digit plus a
  multiple of D_j below alpha D_j), the key products are summed over Q P, and (c - w) / P is taken
  on the CRT value c. The model's result must equal it in every word.
- It must differ from round(c / P) by at most k in every coefficient.
- c0 + c1 s minus d s' must stay below N 6 sigma (sum of alpha D_j) / P + k (1 + ``|s|_1``). For
  ``CMULT`` and ``ROTATE`` we add N times this bound to the slot error bound.

The arithmetic of each micro-operation is given in the Micro-operations section of the interface
specification.

Testbench
---------

``dv/top/common/lmf_top_harness.sv`` holds ``lmf_top`` with its ``LANES`` and ``PAGES`` parameters,
the AXI4-Lite host model, the data memory model, the key store model, the bus monitors, a cycle
watchdog and the script interpreter. A test's top module instantiates the harness with its sizes and
calls ``run``. Every bus model shares ``rst_n`` with the block. The checker ``lmf_top_chk`` is bound
to ``lmf_top`` under Verilator, and ``lmf_fifo_chk`` and ``lmf_skid_chk`` to every ``lmf_fifo`` and
``lmf_skid`` inside it, as in the unit tests (``dv/top/common/sva.f``). Any 16-lane build of the
harness runs any 16-lane case directory with ``+casedir=DIR``, and ``+test=NAME`` sets the name
printed in the result line.

Apart from the upset campaign below, faults are injected only at unit boundaries of the unit
boundaries note, with ``force`` on nets of ``lmf_top`` for one cycle: the ``cpl_status`` of a unit's completion, one data bit of a unit's
scratchpad write port, and the poison bit of one lane of a read response or of a write. The design has
no switch for fault injection. An uncorrectable operand word is made with the poison bit, on the read
response or on the write that stores it, because the testbench does not reach into the scratchpad
macro models. The one stored-bit upset at the top is in a twiddle slot of the streamer: two bits of one
word of a slot beat are inverted in the ``fakeram7_256x256`` model of that slot
(``u_key.u_twid.g_slot[s].u_ram``).
watchdog and the script interpreter. The harness is itself the top module. It is built once for each
pair of sizes, and the test is chosen when the simulation starts, by ``+test=NAME`` and
``+casedir=DIR``. Every bus model shares ``rst_n`` with the block. The checker ``lmf_top_chk`` is bound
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
   * - 0x1_4040_0000, 16 MB
     - key store: twiddle tables and key limbs

Host addresses use bit 32, so every ``_HI`` register is exercised. The default read window covers the
data memory and the key store.

The script is one command per line. Addresses, data and masks are hexadecimal, counts and cycles
decimal.

.. list-table:: Script commands
   :header-rows: 1

   * - command
     - action
   * - ``size LANES PAGES``
     - the sizes the case was written for, first in every script. A build of other sizes fails the
       test.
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
   * - ``rate NAME A B COUNT LIMIT [ALLOWANCE]``
     - slot ``A`` less slot ``B`` over ``COUNT`` operations, which fails when it is missing, zero,
       negative or above ``LIMIT`` cycles per operation plus ``ALLOWANCE`` cycles over the run
   * - ``guard``, ``guard_check``
     - counts data-master bursts that touch a range
   * - ``record_guard LO HI``
     - a record written into the range must find no write burst open, and restarts the guard count
   * - ``reset CYCLES [ADDR VALUE MASK]``
     - reset of the block and the bus models, optionally with a register read presented in the first
       cycle after it
   * - ``latency``, ``pressure``
     - random latency and ready or valid percentages of a memory model
   * - ``idle``, ``quiet``, ``wait_writes``, ``wait_keys``, ``wait``, ``initdone``, ``irq``
     - waits and checks on bus activity, ``STATUS.INIT_DONE`` and the interrupt pin
   * - ``error data|key SLOT LO HI RESP [RW]``, ``noerror data|key``
     - answers every burst that touches ``[LO, HI]`` with ``RESP``, on reads, writes or both for the
       data memory (``RW`` bit 1 reads, bit 0 writes)
   * - ``hold SLOT LO HI CYCLES``
     - answers every data read burst that touches ``[LO, HI]`` after ``CYCLES`` cycles instead of
       its random latency (four slots)
   * - ``hold_key SLOT LO HI CYCLES``
     - the same for key read bursts
   * - ``residue mau|ntt CTX OP DST COUNT``
     - follows the micro-operation of that context, opcode and destination from its issue by its tag,
       and forces its first ``COUNT`` completions to ``ST_RESIDUE``
   * - ``flip mau|ntt``
     - flips data bit 5 of lane 2 on the first scratchpad write of the operation chosen by ``residue``
   * - ``residue_check FAILED REISSUES``, ``flip_check``
     - failed completions and reissues seen, and whether the flip happened
   * - ``poison read|load CTX OP DST``, ``poison_check``
     - sets the poison bit of lane 3 in the first ``MAU_RD0`` read response after a MAU operation
       issues (``read``), or in the first row that the data DMA writes after a LOAD issues (``load``),
       so that the word is stored as poison. With ``load`` bit 0 of the lane's residue is inverted
       as well, as on any poisoned word, because the write port fails a poison bit on a matching
       residue.
   * - ``drain REC_LO REC_HI``, ``drain_range LO HI``, ``drain_open MIN``, ``drain_check``
     - tracks the bursts of a faulted context by address and ID: none may be open when its record
       is written, and none may start after it
   * - ``watch read|write|key LO HI``, ``watch_count N``
     - notes the first data read, data write or key read burst that touches ``[LO, HI)`` and counts
       them all, and checks the count
   * - ``mark N write|record|latest|watch [TIMEOUT]``
     - stores in figure slot ``N`` the cycle of the last register write, of the last record, the
       later of that record and the slot, or of the watched burst (waiting for it)
   * - ``span N A B``, ``ratio NAME A B PERCENT``
     - stores slot ``A`` less slot ``B`` in slot ``N``, and fails when slot ``A`` exceeds slot ``B``
       by more than ``PERCENT``
   * - ``scrub_clear``, ``scrub_check MIN``
     - counts the cycles with ``scrub_err_valid`` naming the page that ``poison load`` wrote
   * - ``mark N kill_done TIMEOUT``
     - stores in slot ``N`` the cycle of the first ``kill_done`` pulse after the last register write,
       waiting for it
   * - ``retire_skip CTX``, ``retire_rate NAME N WINDOW PERCENT``
     - leaves one context out of the retire count, and compares the retire rate of the ``WINDOW``
       cycles from slot ``N`` with that of the ``WINDOW`` cycles before it (see the page release
       section). The test fails when the later rate is lower by more than ``PERCENT``.
   * - ``context_rate NAME CTX N WINDOW PERCENT``
     - the check of ``retire_rate`` on the retires of one context only
   * - ``retire_gap NAME A B WINDOW``, ``bind_wait NAME A B WINDOW``
     - fails when the longest gap without a counted retire, or the longest run of cycles with
       ``bind_valid`` high and ``bind_ready`` low, from slot ``A`` to slot ``B`` is longer than the
       longest of the ``WINDOW`` cycles before slot ``A``
   * - ``retire_trace N LEAD TRAIL STEP``
     - prints the counted retires of every context in steps of ``STEP`` cycles, from ``LEAD`` cycles
       before slot ``N`` to ``TRAIL`` cycles after it
   * - ``twiddle_flip BEAT COUNT``, ``twiddle_check CONTEXTS``
     - inverts bits 40 and 41 of the RAM row that holds ``BEAT`` in a twiddle slot as the slot's
       ``tw_slot_ready`` rises, for the next ``COUNT`` rises. The check wants ``CONTEXTS`` contexts
       bound to the slot at the first flip, one NTT reissue per bound transform, and no reissue
       elsewhere.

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
- Data master read IDs are 0 to 63, its write IDs 0 to 47 and key master IDs 0 to 31. A burst is in
  flight from its address to its last read beat or its write response, and one ID can hold several,
  as a chunk that reaches a 4 KB boundary does. Reads and writes are counted apart. At most 32 data
  bursts (IDs 0 to 31) and 32 key bursts are in flight, and a ring ID (32 and up) holds at most one
  burst.
- The bursts of one ID complete in issue order. ``RLAST`` comes on beat ``ARLEN + 1`` of the oldest
  read open on the ID, and a write response answers the oldest write open on its ID, whose last data
  beat must have gone.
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

- the job's limbs are loaded after a first doorbell, and the bench waits until the data memory has
  been quiet for 200 cycles, so the limbs are resident;
- a second doorbell rings for the operations and JOB_END;
- memory latencies are fixed (data 200 cycles, key 400 cycles), so descriptor fetch, expansion,
  JOB_END and the record write cancel out.

Each measured job guards the input limbs, and a read burst of them between the second doorbell and the
record fails the test. A measurement that is missing, zero or negative also fails it. The checked job
(load, operation, store, compare with the model) runs before the measured jobs.

The cold NTT figure is the job with one transform less the job with none, with ``TW_INVAL`` written
first. The prefetched figure is the job with two dependent in-place transforms less the job with one,
so the second transform finds its table in a slot. Each NTT figure still contains one expansion (at
least 8 cycles) that the target does not count, so the measurement is conservative.

The element-wise product target is a rate, 90 % of the peak of one row per cycle, so 284 cycles for the
256 rows of a 65,536-word limb at 256 lanes. The ``mul_65536`` figure is the job with eight products
less the job with none, divided by eight. The eight products read the same two resident limbs and
each writes its own handle, so none waits for another. The figure still holds one pipeline fill,
one retire and the release of the eight results at JOB_END, spread over the eight products. The job
with one product less the job with none is printed as ``mul_65536_latency``, which has no target.
These jobs need ten limbs, so both target tests run at the full 2,048 pages.

``top_mul_rate`` runs the same case at 16 lanes on 4,096-word limbs, which also have 256 rows, and
holds it to the same 284 cycles. It is a proxy in CI for the 256-lane test and not the target.

The arithmetic unit's write stream settles on a bank according to the lane latency (see MAU streams
in the architecture note). ``top_mul_rate_deep`` therefore runs the proxy on a build whose lanes are
two stages deeper (``+mau_extra_stages=2`` in its ``args``, which the runner turns into a separate
harness build), and the unit tests ``mau_target`` and ``mau_target_deep`` hold one 256-lane product,
from issue to completion, to 284 cycles at both lane latencies. Both took 282 cycles in Verilator.

.. list-table:: Figures at 256 lanes (``make top-target``)
   :header-rows: 1

   * - figure
     - measured
     - limit
   * - ``ntt_65536_cold``
     - 4,692 cycles
     - 4,800
   * - ``ntt_65536_prefetched``
     - 4,719 cycles
     - 4,800

Both target tests ran at 2,048 pages under ``make top-target``: ``top_target_ntt`` gave the figures
above, and ``top_target_mul`` 276.87 cycles a product over eight back-to-back products (296 for one
product alone). These runs predate the MAU's present stream order, two-stage lane adder and field
copies, and ``top_target_mul`` has not run on them yet.

.. list-table:: Proxy figures at 16 lanes (``top_mul_rate``)
   :header-rows: 1

   * - figure
     - measured
     - limit
   * - ``mul_4096``
     - 278.50 cycles per product
     - 284
   * - ``mul_4096_latency``
     - 299 cycles
     - none
   * - ``mul_4096`` with ``MAU_EXTRA_STAGES`` = 2 (``top_mul_rate_deep``)
     - 277.25 cycles per product
     - 284
   * - ``mul_4096_latency`` with ``MAU_EXTRA_STAGES`` = 2
     - 299 cycles
     - none

The figures come from Verilator, run with ``dv/scripts/run_all.sh`` on the present stream order,
two-stage lane adder and field copies. The earlier design measured 274.12 and 296 cycles.

Before the MAU's write stream claimed its bank ahead of the reads, the proxy measured 325.25 cycles
per product in Verilator and Icarus. The first product streamed its 256 rows without a gap, and from
the second product on every MAU stream idled one cycle per page of 4 rows. The write stream started
each product behind its destination translation, settled one bank behind the ``SRC1`` read and lost
its bank once per page, with the result queue full. The MAU streams section of the
microarchitecture describes the claim order that removed the gap.

The change also moves ``top_contain_watchdog`` by a few cycles, and its last job then overruns the
800-cycle budget at the default data memory seed. We traced that job with and without the change.
The MAU is idle during it, and every cycle that differs is memory latency, because the earlier shift
changes the random draws of the data memory model. The job consists of two dependent parameter reads,
a LOAD and a STORE, each waiting for at least one random round trip of 8 to 160 cycles. The parts
that do not wait on memory took the same cycles in both runs, within one cycle (the STORE, for
example, raises its first write address 53 cycles after its issue in both).

.. list-table:: Last victim job of ``top_contain_watchdog`` (cycles from admission)
   :header-rows: 1

   * - part
     - without the change
     - with the change
   * - header beat read
     - 73
     - 114
   * - prime beat read
     - 110
     - 73
   * - LOAD, first address to last data
     - 158
     - 192
   * - STORE, issue to last write response
     - 273
     - 344
   * - total
     - 728 (JOB_END)
     - 804 (watchdog expiry)

The design without the change also overruns the budget at other data memory seeds. Over
``+data_seed=1`` to ``16``, seeds 5, 6 and 15 expire without it and seeds 4, 5, 6, 11 and 15 with
it. Seed 11 is the default. At 12 of the 16 seeds both designs give the same record, and of the
other four the change makes two jobs overrun, one faster and one slower within the budget.

Tests
-----

Top-level tests run at 16 lanes, apart from the two target tests at 256 lanes. A top-level test is a
directory ``dv/top/<name>/`` with two files:

- ``prep.py`` writes the case directory (script, memory images, expected images) with the reference
  model;
- ``args`` holds the plusargs of the run, among them ``+lanes``, ``+pages`` and
  ``+mau_extra_stages``, which pick the build (16, 256 and 0 when absent), and ``+max_cycles`` for
  the watchdog.

An optional ``sims`` file names the simulators (both by default). A test that holds a file named
``full_size`` is left out of ``make test`` and runs under ``make top-target``. A test written as a
wrapper module with its own ``test.f`` is converted by deleting the wrapper, ``test.f`` and ``sva.f``,
and adding its sizes to ``args`` if they are not 16 lanes and 256 pages.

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
     - Verilator, Icarus
   * - ``top_ext_product_1024``
     - 16, 2,048
     - one job: LOAD of an RLWE ciphertext, EXT_PRODUCT through the shipped microcode with l = 3 and
       the output in place, STORE, JOB_END; random latency and backpressure on both masters; stored
       ciphertext, record, context status, ``IRQ_STATUS`` and the ``irq`` pin
     - Verilator
   * - ``top_ext_product_2048``
     - 16, 2,048
     - the same at N = 2,048 with l = 2 and a separate output run, with a peak of 448 pages
     - Verilator
   * - ``top_cmux_1024``, ``top_cmux_2048``
     - 16, 2,048
     - one job at N = 1,024 (l = 3) and 2,048 (l = 2): LOAD of d0 and d1, ``CMUX`` with a selector
       of 1 into a new run, with a selector of 0 in place of d0 and with a selector of 1 in place of
       d1, each STOREd; all three outputs, and each decrypts in the model to the message it selects.
       The 2,048-point job declares 512 pages.
     - Verilator
   * - ``top_sample_extract_1024``, ``top_sample_extract_2048``
     - 16, 2,048
     - ``SAMPLE_EXTRACT`` of samples 0 to 2 and of N - 2 and N - 1 in two commands: every mask and
       both body limbs, each sample decrypting in the model to its message coefficient
     - Verilator
   * - ``top_blind_rotate_1024``, ``top_blind_rotate_2048``
     - 16, 2,048
     - LOAD of an accumulator and an LWE mask, ``RDIV`` of the mask to modulus 2N, ``BLIND_ROTATE``
       of indices 5 to 7 (l = 3) and 2,046 and 2,047 (l = 2), STORE. The model's accumulator
       decrypts to the test polynomial times X^(sum of a_i s_i - b).
     - Verilator
   * - ``top_lwe_keyswitch_1024``, ``top_lwe_keyswitch_2048``
     - 16, 2,048
     - LOAD of an LWE mask of dimension N and an accumulator holding the body, ``LWE_KEYSWITCH`` of
       indices 0 to 2 and N - 2 and N - 1 in two commands to n = N / 4 (l = 3 at N = 1,024, l = 2
       at N = 2,048), STORE. The model's result decrypts under the small key to the body minus the
       switched part of the inner product.
     - Verilator
   * - ``top_sample_extract_corner_1024``
     - 16, 2,048
     - ``SAMPLE_EXTRACT`` of sample 0 alone and of sample N - 1 alone, and the same two samples by raw
       ``EXTRACT`` (the body limb as ``EXTRACT`` at 0 of ``EXTRACT`` at j); all four limbs of each,
       equal between the two forms and decrypting in the model to the message coefficient
     - Verilator
   * - ``top_blind_rotate_corner_1024``
     - 16, 2,048
     - ``MONO_INDIRECT`` of an accumulator by a mask word of 2N - 1 with ``IMM`` bits set above
       log2 N, STORE, then ``BLIND_ROTATE`` (l = 2) of indices 0 to 2 and 3 to 5 in two commands over
       the exponents 0, N, 2N - 1, 2N (which acts as 0), 7 * 2N + 5 (which acts as 5) and 2N - 1
       under a key bit of zero, STORE. Both stored accumulators decrypt in the model to the test
       polynomial times the expected monomial. Needs ``MONO_INDIRECT`` and ``MONO_SUB_INDIRECT``.
     - Verilator
   * - ``top_bootstrap_1024``
     - 16, 2,048
     - a programmable bootstrap of one LWE sample with n = 16 and p = 4 through the job of the
       programmable bootstrap section, with l = 2 and base 2^7 for both the blind rotation and the key
       switching, STORE of the switched sample. The ring secret has 16 ones, and every index whose key
       bit is zero reads one shared encryption of zero with stride 0. The model's result decrypts to
       f(m). The test prints the cycles from doorbell to completion record (``measure 0``). Needs
       ``MONO_INDIRECT``, ``MONO_SUB_INDIRECT`` and ``MAC_BROADCAST``.
     - Verilator
   * - ``top_bootstrap_dense_1024``
     - 16, 2,048
     - four programmable bootstraps as in ``top_bootstrap_1024``, one for each message m = 0 to 3,
       under a uniform binary ring secret. Each runs in its own context, all four are rung at
       once, and they read the same keys. The LWE key switching key is dense (N l rows, 8 MB with
       l = 2) and is read by five ``LWE_KEYSWITCH`` commands of up to 255 indices. Every result
       decrypts in the model to f(m). The test prints the cycles from the first doorbell to each
       record (figures ``bootstrap_0`` to ``bootstrap_3``), which were 1,311,716 to 1,318,377,
       against 511,257 for the one bootstrap of ``top_bootstrap_1024``.
     - Verilator
   * - ``top_pack_1024``, ``top_pack_2048``
     - 16, 2,048
     - ``PACK`` of 8 LWE samples at N = 1,024 and of 4 at N = 2,048 (l = 3, base 2^8): one
       conversion, the merges of every level and the trace steps down to the subring, STORE. The
       model's ciphertext decrypts to N times each sample's phase on its coefficient and to zero
       elsewhere. The test prints the cycles from doorbell to completion record, which were 84,539
       at N = 1,024 and 142,616 at N = 2,048.
     - Verilator
   * - ``top_pack_tree_2_1024``, ``top_pack_tree_8_1024``, ``top_pack_tree_32_1024``,
       ``top_pack_tree_8_2048``
     - 16, 2,048
     - one ``PACK`` command of ``SEQ`` 24 (l = 3, base 2^8) packing 2, 8 and 32 LWE samples at
       N = 1,024 and 8 at N = 2,048: the conversions, every merge level and the trace steps, then
       STORE. The model's ciphertext decrypts to N times each sample's phase on coefficient
       j N / n and to zero elsewhere. The test prints the cycles from doorbell to completion
       record, which were 67,810, 96,350 and 247,763 at N = 1,024 and 200,217 at N = 2,048.
     - Verilator
   * - ``top_rescale_1024``, ``top_rescale_4096``
     - 16, 2,048
     - LOAD of a CKKS ciphertext of 4 primes (N = 1,024) or 3 primes (N = 4,096) in evaluation form,
       ``RESCALE`` in place twice or once, each followed by a FREE of the dropped pair, STORE. The
       model's result equals round(c / q) done on the integers and decodes within the bound. The
       4,096-point job declares 1,024 pages.
     - Verilator
   * - ``top_mod_lower_1024``, ``top_mod_lower_4096``
     - 16, 2,048
     - ``MOD_LOWER`` of a 3-prime ciphertext to 2 primes into a new run, FREE of the input, STORE;
       the pairs are the input's and decode within the bound
     - Verilator
   * - ``top_mod_raise_1024``, ``top_mod_raise_4096``
     - 16, 2,048
     - ``MOD_RAISE`` of a ciphertext of prime 0 to 3 primes into a new run, STORE. The model's result
       equals the centred lift done directly, and its phase modulo q_0 decodes within the bound.
     - Verilator
   * - ``top_bfv_mod_switch_1024``, ``top_bfv_mod_switch_4096``
     - 16, 2,048
     - LOAD of a 3-prime BFV ciphertext with plaintext modulus 65,537, ``MOD_LOWER`` through
       sequence 14 in place, FREE of the dropped pair, STORE. The model's result equals round(c / q)
       done on the integers and decrypts to the plaintext.
     - Verilator
   * - ``top_bfv_mod_switch_f1``
     - 16, 256
     - LOAD of a BFV ciphertext over primes 1 and 2 of a 3-prime parameter block, ``MOD_LOWER``
       through sequence 14 with V = 2 and f = 1 (immediate 1 = 0x00020001) in place, FREE of the
       dropped pair, STORE. The model runs the command as ``RESCALE`` with the same operands, and its
       result must equal round(c / q_2) taken by CRT over primes 1 and 2 and decrypt to the plaintext.
     - Verilator
   * - ``top_bfv_mul_1024``, ``top_bfv_mul_4096``
     - 16, 2,048
     - LOAD of two BFV ciphertexts over one prime with plaintext modulus 97 (N = 1,024) or 17
       (N = 4,096), ``CMULT`` through sequence 23, FREE of the inputs, STORE. The model's result
       equals round(t d / q0) of the tensor done with exact fractions followed by the key switch of
       d2 on the integers, lies within 1 of round(c / P) after that switch, and decrypts to the
       product of the plaintexts modulo t.
     - Verilator
   * - ``top_bfv_mul_l2_4096``, ``top_bfv_mul_l3_4096``
     - 16, 2,048
     - LOAD of two BFV ciphertexts over L = 2 or 3 primes with plaintext modulus 17, the multiply
       over several primes (sequences 28 to 31, ``KEYSWITCH`` 2 and the ``ADD`` pairs), STORE. The
       job lists 2L + 2 primes of 31 bits. The model's result equals the four products lifted, scaled
       and summed on the integers as the specification orders it, followed by the key switch of d2
       on the integers. Every scaled product lies 0 to L - 1 below round(t d / Q) taken with
       integer division, and the result decrypts to the product of the plaintexts modulo t.
     - Verilator
   * - ``top_bfv_mul_depth2_4096``
     - 16, 2,048
     - as above with L = 3, two multiplies in one job, the second taking the first one's output and
       a third ciphertext. Both multiplies are checked on the integers, and the result decrypts to
       the product of the three plaintexts modulo t.
     - Verilator
   * - ``top_bfv_mul_limits_1024``
     - 16, 2,048
     - the multiply at L = 2 and N = 1,024 in a job whose parameter block lists 2L + 1 primes, then
       sequence 28 with L = 0. Each faults with ``LMF_FAULT_PARAM``, at the first operation on prime
       2L + 1 and at the header, with the error log detail of the model, and the context is cleared.
       A multiply with all 2L + 2 primes follows and is checked as above.
     - Verilator
   * - ``top_keyswitch_1024``, ``top_keyswitch_4096``
     - 16, 2,048
     - LOAD of a random d over 3 primes (N = 1,024) or 2 primes (N = 4,096), ``KEYSWITCH`` with
       digits of one prime and one special prime, a relinearization key (s' = s^2), STORE of the
       result over Q
     - Verilator
   * - ``top_keyswitch_d3a1_2048``, ``top_keyswitch_d3a1_4096``
     - 16, 2,048
     - as above with L = 3, dnum = 3 and alpha = k = 1
     - Verilator
   * - ``top_keyswitch_d1a3_2048``, ``top_keyswitch_d1a3_4096``
     - 16, 2,048
     - as above with L = 3, dnum = 1 and alpha = k = 3 (sequence 17)
     - Verilator
   * - ``top_keyswitch_d2a2_2048``, ``top_keyswitch_d2a2_4096``
     - 16, 2,048
     - as above with L = 4, dnum = 2 and alpha = k = 2 (sequence 16)
     - Verilator
   * - ``top_cmult_1024``, ``top_cmult_4096``, ``top_cmult_d2a2_2048``
     - 16, 2,048
     - LOAD of two CKKS ciphertexts at scale 2^30 over 3 primes (N = 1,024), 2 primes (N = 4,096)
       or 4 primes in digits of 2 (N = 2,048), ``CMULT``, STORE of the product, ``RESCALE`` by the
       last prime of Q, STORE. The rescaled result decodes to the product of the slots within the
       bound.
     - Verilator
   * - ``top_rotate_1024``, ``top_rotate_4096``, ``top_rotate_d2a2_2048``
     - 16, 2,048
     - ``ROTATE`` by 3 slots (N = 1,024, 3 primes), 1 slot (N = 4,096, 2 primes) or 5 slots
       (N = 2,048, 4 primes in digits of 2) with its key for s(X^k), STORE. The result decodes to
       the rotated slots within the bound.
     - Verilator
   * - ``top_ckks_chain_2048``
     - 16, 2,048
     - one job at N = 2,048 over 4 primes and one special prime: ``CMULT``, ``RESCALE`` by q_3 and
       ``ROTATE`` by 2 slots, whose special prime is the dropped q_3, STORE. It decodes to the
       rotated product within the bound. A second job in the same context follows at N = 1,024 with
       30-bit primes: ``KEYSWITCH`` over 2 primes in one digit with 2 special primes, checked on the
       integers.
     - Verilator
   * - ``top_cmult_d1a3_2048``, ``top_rotate_d1a3_2048``
     - 16, 2,048
     - ``CMULT`` and ``ROTATE`` by one slot as above, with L = 3, dnum = 1 and alpha = k = 3
       (sequences 19 and 21)
     - Verilator
   * - ``top_keyswitch_levels_2048``
     - 16, 2,048
     - one job with the special primes first and one relinearization key made for L = 4, dnum = 2,
       alpha = k = 2: LOAD of a random d, ``KEYSWITCH`` through sequence 25 and STORE at level 4,
       then at level 3 (last digit cut to one prime) and level 1 (one digit of one prime). Each
       result equals the switch with the cut digits done on the integers, lies within k of
       round(c / P), and its phase differs from d s^2 by less than the key noise bound of the kept
       digits.
     - Verilator
   * - ``top_ckks_levels_chain_2048``
     - 16, 2,048
     - one job on one key set made for L = 4 (relinearization and rotation keys, one conversion
       table): ``CMULT`` at level 4, ``RESCALE``, ``ROTATE`` by one slot at level 3, ``CMULT`` by a
       third ciphertext at level 3 and ``RESCALE``, with a STORE after each switch and at the end.
       Each switch equals its integer computation, each rescale round(c / q), and the result
       decodes to the rotated product times the third message within a bound composed step by step.
     - Verilator
   * - ``top_keyswitch_levels_65536``
     - 256, 2,048
     - ``KEYSWITCH`` through sequence 25 at N = 65,536 with L = 5 (dnum 3, the top digit of one
       prime), the largest L that fits the 2,048 pages, checked as above on the integers. It has a
       ``full_size`` file and runs under ``make top-target`` only, with 64 MB of key memory in the
       256-lane harness.
     - Verilator
   * - ``top_sequence_fault``
     - 16, 2,048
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
     - Verilator, Icarus
   * - ``top_first_read``
     - 16, 256
     - the first job after reset and the first job after a reset with loads and stores in flight,
       each rung with ``INIT_DONE`` already set and the data memory answering in 20 cycles: the
       first read burst of the job's first LOAD within 300 cycles of the doorbell, and the job's
       product. The limb read is timed, not the descriptor fetch, because it is the first read
       that needs the job admitted. Both reads came 141 cycles after their doorbells
     - Verilator, Icarus
   * - ``top_addr_window``
     - 16, 256
     - STOREs below the write window, ending one beat past it, far outside it and with a bad stride,
       and a LOAD outside the read window: each faults with ``LMF_FAULT_ADDR`` and issues no burst
       to the range; fault record, ``CTX_STATUS``, ``IRQ_STATUS``, error log entry and detail,
       ``FAULT_COUNT``, fault clear; then a STORE at the top of the window
     - Verilator
   * - ``top_burst_4k_cross``
     - 16, 256
     - five jobs, each a LOAD from, a STORE to and a KEY_LOAD from an address 64 k bytes past a 4 KB
       boundary (k = 1, 5, 8, 12 and 15), every limb stored again and checked against the model.
       The chunk at the boundary goes out as two bursts on one ID, which the top checker follows
       burst by burst. Random latency and backpressure on both masters.
     - Verilator
   * - ``top_abort``
     - 16, 256
     - abort after 12 of 128 store bursts have started on a slow write channel: the fault record only
       after the last write response, no burst to the output after the record, a second abort
       ignored, fault clear and a new job
     - Verilator
   * - ``top_retry_inplace``
     - 16, 256
     - one job each: ``x = NTT(x)`` with a store of the transform and the younger ``x = a * b``
       behind it, ``y = NTT(x)`` with the younger ``x = a * b``, and ``x = x + a * b`` with the
       younger ``a = b + b``; first the chosen operation's first completion is forced to
       ``ST_RESIDUE``, then the in-place NTT and MAC fail through one flipped bit on their first
       scratchpad write; one reissue each, stored results, ``FAULT_COUNT`` of the NTT and MAU, no
       error log entry
     - Verilator
   * - ``top_retry_second``
     - 16, 256
     - the containment checks below for an in-place NTT whose completion is forced to ``ST_RESIDUE``
       twice (``LMF_FAULT_RESIDUE``), with one reissue between and a ``FAULT_COUNT`` of 2
     - Verilator
   * - ``top_contain_uncorr``, ``top_contain_uncorr_stored``, ``top_contain_data_read``,
       ``top_contain_data_write``, ``top_contain_key_read``, ``top_contain_watchdog``,
       ``top_contain_abort``
     - 16, 256
     - the containment checks below for, in turn, a poisoned source word of a ``MUL`` on its read
       and on the LOAD that stored it (``LMF_FAULT_UNCORR``, the second with the survivor's load
       finished before the victim is rung), SLVERR on one limb of a LOAD and of a STORE
       (``LMF_FAULT_DATA_BUS``), SLVERR on one limb of a ``KEY_LOAD`` (``LMF_FAULT_KEY_BUS``), a
       watchdog budget of 800 cycles against eight transforms (``LMF_FAULT_WATCHDOG``) and a host
       abort (``LMF_FAULT_ABORT``)
     - Verilator
   * - ``top_abort_key``
     - 16, 256
     - the containment checks for an abort with at least one burst of a six-limb ``KEY_LOAD`` open,
       key latency 400 to 800 cycles
     - Verilator
   * - ``top_quota_wait``
     - 16, 256
     - a job holding 160 pages; jobs of 150, 150 and 48 pages queued behind it in that order, all
       still QUEUED 500 cycles later; a job declaring 120 pages against a quota of 100 gets its QUOTA
       record while they wait, raises ``DONE`` and leaves its context IDLE; the jobs are admitted in
       arrival order with no bypass (neither later job has a record when the first has), results
     - Verilator
   * - ``top_quota_tight``
     - 16, 256
     - one context issues a transform, a sum, an automorphism and a rounded division of one loaded
       limb together, against the peak that the model counts for them one at a time (112 pages),
       while a second context waits for admission with a peak one page above what is left free;
       both records in order, results
     - Verilator
   * - ``top_fault_codes``
     - 16, 256
     - on one context: a clean job with ``NOP``, ``FENCE`` and a ``FREE`` between two loads of one
       handle; then, each followed by its fault record, ``CTX_STATUS``, error log entry and a fault
       clear, micro-operation opcode 0x1F (``LMF_FAULT_OPCODE``), a destination run past handle
       255 (``LMF_FAULT_HANDLE``), a source never loaded (``LMF_FAULT_UNMAPPED``), a source of
       prime 0 read on prime 1 (``LMF_FAULT_PARAM``), SLVERR on the parameter block fetch
       (``LMF_FAULT_RING_BUS``) and a declared peak of one limb for a load of two
       (``LMF_FAULT_QUOTA``); last a clean job at N = 2,048 on two other primes, results
     - Verilator
   * - ``top_followup_admit``
     - 16, 256
     - context 0 runs twelve transforms with a second job rung behind it; context 1 is admitted and
       completes while context 0 is still in RUN with no record and the first job's
       ``JOB_NUMBER``; then both jobs of context 0 complete in order, results
     - Verilator
   * - ``top_contain_release``
     - 16, 2,048
     - the page release scenario below with the fault only: at most 5,000 cycles from the abort to
       the parameter fetch of a job that needs every page of the aborted context, results
     - Verilator
   * - ``top_contain_throughput``
     - 16, 2,048
     - the other contexts of the same scenario alone and then with the fault: at most 1 % more
       cycles with the fault, results
     - Verilator
   * - ``top_contain_release_busy``
     - 16, 2,048
     - the release beside fifteen contexts below: at most 5,000 cycles from the abort to
       ``kill_done`` and to the fault record, a drop of at most 1 % in the other contexts' retire
       rate, no longer bind wait or retire gap during the kill than before it, results of 45 jobs,
       then a job that declares every page
     - Verilator
   * - ``top_contain_twiddle_uncorr``
     - 16, 2,048
     - two contexts bound to one forward table slot with a double-bit error in it: each transform is
       reissued once, the table is fetched once more, no context faults and both results match; both
       then run again
     - Verilator
   * - ``top_contain_twiddle_uncorr_twice``
     - 16, 2,048
     - the same with the refill hit as well: both reissues fail and both contexts fault with
       ``LMF_FAULT_TWIDDLE``; after the clear both run correctly
     - Verilator
   * - ``top_contain_shared_fill``
     - 16, 2,048
     - two contexts whose transforms share one forward table fill, with key reads of 1,000 to 1,200
       cycles: an abort of context 0 during the fill leaves context 1 with a correct result and no
       second fill; SLVERR on the fill faults both with ``LMF_FAULT_TWIDDLE`` and no refetch; both
       then run correctly
     - Verilator
   * - ``top_twiddle_slverr``
     - 16, 256
     - two contexts transform at N = 2,048 with one forward table, whose 21 beats are filled in two
       bursts, with key reads of 600 to 700 cycles, and only the first burst is answered SLVERR.
       Both fault with ``LMF_FAULT_TWIDDLE``, both error log entries name source 7,
       ``FAULT_COUNT[7]`` reads 1 and every other counter 0. Both then run correctly.
     - Verilator
   * - ``top_count_data_slverr``, ``top_count_key_slverr``
     - 16, 256
     - one context at N = 1,024 with a LOAD (or a KEY_LOAD) of one limb and a STORE of it. Memory
       answers the second and fourth of the limb's four 1 KB bursts with SLVERR. The job gets one
       ``DATA_BUS`` (or ``KEY_BUS``) record after its bursts drain, the error log holds one entry
       naming source 6 (or 7), ``FAULT_COUNT[6]`` (or ``[7]``) reads 2 and every other counter 0.
       The same job then runs without errors and the counts stay.
     - Verilator
   * - ``top_count_held_abort``
     - 16, 256
     - the second burst of a one-limb LOAD is held by memory for 3,000 cycles and answered SLVERR,
       and the context is aborted while it is held. One ABORT record after the drain, no second
       record, the abort as the first log entry, ``FAULT_COUNT[6]`` reads 1 and every other counter
       0. Whether the dead burst's error adds a log entry is not checked.
     - Verilator
   * - ``top_contain_poison_refill``
     - 16, 256
     - context 0 faults on a poisoned word stored by its LOAD (``LMF_FAULT_UNCORR``); context 1 then
       declares all 256 pages and loads 16 limbs with reads of 6,000 to 8,000 cycles while the patrol
       reports the poisoned page at least once; context 1 completes with correct results and the
       error log holds one entry
     - Verilator
   * - ``top_kill_auto_coef_sweep``
     - 16, 256
     - context 9 (N = 4,096) loads a limb and runs two ``AUTO_COEF`` from it, and context 4
       (N = 1,024) runs a LOAD, an ``AUTO_COEF`` with k = 0x45F and a STORE, rung 250 cycles after
       context 9's first read burst; in 13 rounds context 9 is aborted 300 to 1,020 cycles after
       that burst, and every round gives context 9 its ABORT record and context 4 an OK record and
       the model's limb
     - Verilator
   * - ``top_abort_queue_head``
     - 16, 256
     - the queue head scenario below: the head's ABORT record within 5,000 cycles of its abort, the
       job queued behind it admitted within 5,000 cycles, the holder's job and the follower's job
       complete with OK and their results, the head runs a job after the clear
     - Verilator
   * - ``top_abort_queue_head_holder``
     - 16, 256
     - the same with the holder aborted 20 cycles after the head and a follower that needs the
       holder's pages: the head's record within 5,000 cycles, the follower admitted within 5,000
       cycles of the holder's abort, the holder in KILL with ``LMF_FAULT_ABORT`` while its read is
       held, its record after its bursts have drained and within 5,000 cycles of their end, the
       follower's result
     - Verilator
   * - ``top_kill_four_held``
     - 16, 256
     - the four held kills below: the waiting job admitted within 5,000 cycles of the last of the
       four ``ABORT`` writes, each victim in KILL with ``LMF_FAULT_ABORT`` until its held read
       drains, exactly one ABORT record each and no ``DONE`` bit, a drop of at most 1 % in the
       running context's retire rate, its result
     - Verilator
   * - ``top_watchdog_during_drain``
     - 16, 256
     - a watchdog expiry while another context's kill waits for a held read: the job that ran past
       its budget gets the WATCHDOG record, a job that needs its pages is admitted within 5,000
       cycles of the expiry, the context's next job completes with OK and its result, and the
       killed context's record waits for its drain
     - Verilator
   * - ``top_kill_full_window``
     - 16, 256
     - the full window below: the waiting job admitted within 5,000 cycles of the second abort,
       each victim's ABORT record within 5,000 cycles of its own abort, exactly one record each,
       the four blocked contexts' results once memory answers
     - Verilator
   * - ``top_kill_held_loads_live``
     - 16, 256
     - the live job below: admitted within 5,000 cycles of the last of four aborts, its time from
       admission to record at most 1 % over the same job alone on the idle block, its result, one
       ABORT record per victim
     - Verilator
   * - ``top_kill_mixed_causes``
     - 16, 256
     - five faults of three causes below: ``KILL`` seen within the budget plus 50 cycles of the
       watchdog's parameter fetch, each waiter admitted within 5,000 cycles of the faults whose
       pages it needs, a drop of at most 1 % in the running context's retire rate, one record each
       with its own code, the survivors' results
     - Verilator
   * - ``top_kill_ring_held``
     - 16, 256
     - four contexts with a descriptor or parameter block read held, and a fifth with no burst,
       aborted together (ring reads held, below): the waiting job admitted within 5,000 cycles of the
       last abort, the fifth context's ABORT record within 5,000 cycles of its abort, the running
       context's job time at most 1 % over the same job alone, one record each, its result
     - Verilator
   * - ``top_kill_twiddle_held``
     - 16, 256
     - two contexts aborted while their table fills are held, and a third whose transform waits
       (twiddle fills held, below): the third context's ABORT record within 5,000 cycles of its abort,
       the live context's transform job at most 1 % over the same job before the aborts, one record
       each, its result
     - Verilator
   * - ``top_kill_nine_busy``
     - 16, 2,048
     - nine contexts holding every page the busy contexts leave, aborted together (nine kills,
       below): the waiting job admitted within 5,000 cycles of the last abort, the last ABORT record
       within 5,000 cycles of the last abort, a drop of at most 1 % in the busy contexts' retire
       rate, one record each, the busy contexts' results
     - Verilator
   * - ``top_mixed_stream``
     - 16, 2,048
     - 25 jobs on 16 contexts (external products, CMUX and raw chains of ``NTT_FWD``, ``MUL``,
       ``NTT_INV``, ``ADD`` and ``SUB``, some with a follow-up job), doorbells in random order,
       random latency and backpressure on both masters; every record and result against the model
     - Verilator
   * - ``top_upset_campaign_1`` to ``top_upset_campaign_4``
     - 16, 2,048
     - 500 single-bit upsets each on scratchpad read data and arithmetic lanes during a stream of
       TFHE external products and CMUX, raw transform chains and CKKS rotations and rescales on 12
       contexts; every record and result against the model, outcome of every upset (see the upset
       campaign below)
     - Verilator
   * - ``top_mul_rate``
     - 16, 2,048
     - proxy of ``top_target_mul`` on 4,096-word limbs: eight back-to-back products at most 284
       cycles each, the single-product latency printed, and the result
     - Verilator
   * - ``top_mul_rate_deep``
     - 16, 2,048
     - the case of ``top_mul_rate`` on a build with ``MAU_EXTRA_STAGES`` = 2, held to the same 284
       cycles
     - Verilator
   * - ``top_dispatch_rate``
     - 16, 256
     - dispatch rate at the ports. In each of n contexts a job with one ``MOD_LOWER`` of a test
       sequence is admitted, halted, rung and released by one write of ``HALT`` = 0. A run of 255
       operations per context less a run of 3 is held to 252 max(8, n) cycles, with max(8, n) cycles
       allowed on top, from the release to the last record's address. The sequence loops NOPs for
       n = 1, 2, 8 and 12, and FREEs of unmapped handles for n = 8.
     - Verilator
   * - ``top_dispatch_mix_16``
     - 16, 2,048
     - as ``top_dispatch_rate`` for 8 contexts, with a sequence whose pass of 128 micro-operations
       holds an ADD over a mapped destination, a FREE of a mapped handle, a MONO, 31 FREEs of
       unmapped handles and NOPs, held to 8 cycles per micro-operation of each context. The
       binding rates of the expansion section give 131 bind steps a pass, 8.19 cycles. The
       arithmetic and permutation units are asked for half a row per cycle. A run of two passes is
       stored and compared first. Fails at 8.18 as printed (known failing).
     - Verilator
   * - ``top_dispatch_mix``
     - 256, 2,048
     - the same at 256 lanes, where a limb is 4 rows, with a pass of 16: two ADDs (one over a mapped
       destination), a NEG, three MONOs, five FREEs of mapped handles and five NOPs. The arithmetic
       and permutation units are asked for three quarters of a row per cycle, and the memory
       manager for 2.75 steps per cycle at the binding rates of the expansion section. At those rates
       the release lane takes 25 steps a pass, 12.5 cycles per micro-operation of a context. Run
       under ``make top-target`` on its own, where it fails at 64.50 cycles.
     - Verilator
   * - ``top_target_ntt``
     - 256, 2,048
     - 65,536-point forward NTT of a resident limb, cold and prefetched, each at most 4,800 cycles,
       and the transform result
     - Verilator
   * - ``top_target_mul``
     - 256, 2,048
     - eight back-to-back element-wise products of two resident 65,536-word limbs at most 284
       cycles each, the single-product latency printed, and the result
     - Verilator

The BFV multiply over several primes runs through the block at L = 2 and 3 only. We also ran the
case of ``top_bfv_mul_l2_4096`` through the model alone at N = 1,024 for L = 1, 4, 5 and 6, with
the key switching scratch moved down to handle 132 so that it fits at L = 6. Each result equalled
the computation on the integers and decrypted, and the scaled products lay at most L - 1 below
round(t d / Q). These runs are not part of ``make test``.

Random initial state
~~~~~~~~~~~~~~~~~~~~

Every other test starts from the values that Verilator gives a variable without a reset, which are
zeros by default. The ``top_rand_init`` tests run existing cases from random values instead. The
harness build is built with Verilator's default ``--x-initial unique``, so every variable without an
initializer, in the design and in the testbench, is set by the run-time model, and each test passes
``+verilator+rand+reset+2`` with a fixed ``+verilator+seed+N`` in its ``args``. The RAM models
behind the wrappers start from random contents as well. The tests reuse the shared 16-lane builds of
their sizes, so no harness build is added, and they run in Verilator only.

.. list-table::
   :header-rows: 1

   * - test
     - case
     - LANES, PAGES
     - seed
   * - ``top_rand_init_reset_1`` to ``_3``
     - ``top_reset``
     - 16, 256
     - 1017, 2017, 3017
   * - ``top_rand_init_regs_1``, ``_2``
     - ``top_regs``
     - 16, 256
     - 1029, 2029
   * - ``top_rand_init_mixed_1`` to ``_3``
     - ``top_mixed_stream``
     - 16, 2,048
     - 1041, 2041, 3041

Each ``prep.py`` calls the case of the original test, so the checks are those of the table above,
including the reset outputs in reset and in the first cycle after it, the reset values of the
registers and the results of the mixed job stream. A failure means that some control state is not
reset, and it is a design bug.

All eight tests passed on the current RTL in one run of ``dv/scripts/run_all.sh`` over the eight
directories, which built the 16-lane harness once at 256 pages and once at 2,048 pages. So no
control state that these cases reach was found without its reset. The seed also drives the host
model's ``$urandom`` delays, so the runs of one case differ in timing as well (110,348 to 111,064
cycles for the mixed stream).

The harness and the bus models set every variable they read before its first use, at its
declaration, in an ``initial`` block or under reset (the open burst tables, the read and write
queues of the memory model among them). We checked this by
reading their declarations.

Containment checks
~~~~~~~~~~~~~~~~~~

The containment tests share one scenario (``containment_case`` in ``dv/top/common/cases.py``).
Context 0 and context 1 run on separate primes and tables, so they share no twiddle slot, with random
latency and backpressure on both masters. Context 0 is rung with the failing job (two LOADed limbs,
a two-limb ``KEY_LOAD``, ``MUL``, ``NTT_FWD``, ``ADD`` and a seven-limb STORE) and a follow-up job
behind it. Context 1 is rung at the same time with three forward and inverse transform pairs, so it
runs well past the fault. We check that:

- the fault record of context 0 carries the expected code, ``CTX_STATUS`` reads FAULTED with the
  code and no descriptor held on chip, ``IRQ_STATUS.FAULT[0]`` is set and the oldest error log entry
  names the context and the code;
- every burst of context 0 (its input, output, follow-up output and key ranges) has completed, write
  responses included, when its record is written, and none starts after it;
- the follow-up job never reaches the bus, and ``FAULT_CLEAR`` leaves the context IDLE with
  ``RING_HEAD`` at the tail;
- context 1 writes an OK record and its results equal the model's;
- a job of context 1 that declares all 256 pages is then admitted and completes, so no page or
  reservation of context 0 was kept;
- context 0 runs a new job after the clear.

Page release
~~~~~~~~~~~~

The release tests share one scenario (``release_case`` in ``dv/top/common/cases.py``) at 16 lanes and
2,048 pages, with fixed latencies of 40 cycles on the data master and 60 on the key master and no
backpressure. Context 0 loads 118 limbs and then runs a chain of 41 ``MUL`` into handle 118, so it
holds 1,904 pages with a declared peak of 1,920. Its 1,920 pages leave 128, which fit two
``SAMPLE_EXTRACT`` jobs of 64 pages, so two other contexts run twelve extractions each. They are rung
once the STORE of context 0's last loaded limb is seen on the bus. Context 1 then queues a job that
declares 1,920 pages, which can be reserved only when every page and the reservation of context 0
are back.

The release figure runs from the cycle in which the ``ABORT`` write takes effect at the host port to
the address handshake of context 1's parameter block read. The specification has no free-page
register, and admission is the first event at the ports that needs the pages, so the figure also
contains the admission and the parameter fetch issue.

The throughput figure runs from the first doorbell of the other contexts to the later of their two
records. ``top_contain_throughput`` measures it twice, first with the other contexts alone (no job
of context 0 or context 1) and then in the fault scenario, and both runs extract the same samples.
The fault run may take at most 1 % more cycles than the run alone. Against the run alone, the fault
run also carries the multiplies of context 0 up to the abort and the job of context 1, so the figure
bounds the cost of the kill from above. A fault-free run in which context 0 keeps working would hand
its remaining work back to the others as a gain, and could hide a slowdown that the kill causes.

With the fault the other contexts take 1.5 % more cycles than alone, so the test fails. In one run
outside the suite, with context 0 halted through ``HALT`` at the abort point instead of aborted,
they took 13,222 cycles, against 13,111 in the fault run of the same script. Most of the excess
over the run alone is therefore the work of context 0 up to the abort and the drain of its
operations, which the check charges to the kill.

Release beside fifteen contexts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_contain_release_busy`` (``release_busy_case``) keeps the 1,904 pages of context 0 while all
fifteen other contexts work, with the same latencies as above. Context 0 loads 119 limbs and stores
the last one, and its JOB_END is written to the ring but never rung, so its job stays live, holds its
pages and its declared peak of 1,904, and uses no unit.

Each other context has three jobs in its ring from the start. A job loads one limb, applies four
``MUL`` and four ``ADD`` to it in place, alternately, and stores it. It declares 32 pages. Every job
uses one parameter block. The doorbells are rung once the STORE of context 0 is seen on the bus, and
the abort is written 8,000 cycles later.

The smallest limb the specification allows has 1,024 words, which is 16 pages at 16 lanes, so the
144 pages left by context 0 hold four of these jobs and fifteen at once would need 480. The other
contexts take turns through the admission queue, and every one of them has a job running or queued
from its doorbell until well after the post-fault window. We chose the load so that their retire rate
depends as little as we could make it on how many of their jobs are admitted:

- four in-place chains keep the MAU busy for most of the time. Its issue port holds a waiting offer in
  62 % of the 2,000 cycles before the abort and in 99 % of the 3,000 cycles after it;
- the jobs use no transform. An in-place NTT needs two scratch limbs and a peak of 48 pages, and in
  the earlier form of this test, with three such jobs at a time, the MAU was idle part of the time
  and the rate rose by 36 % when the same operations were reordered.

We measure:

- the release time, from the cycle in which the ``ABORT`` write takes effect to the ``kill_done``
  pulse of the reliability unit. The unit boundaries note defines that pulse as every unit having
  acknowledged the kill and the memory manager having released every page and the reservation of the
  context. It is seen only by its hierarchical name (``kill_done`` in ``lmf_top``). The address
  handshake of the fault record, which waits for ``kill_done``, is the first event at the ports that
  follows the release, and both must be within 5,000 cycles;
- the retire rate of the other contexts. Each window slot is charged to the context of the
  micro-operation issued from it on any of the six issue ports (``*_iss_valid``, ``*_iss_ready``,
  ``*_iss_uop``, ``*_iss_tag``), and a retire is counted when ``ret_valid`` of the scoreboard's retire
  port names that slot. Entries that are never issued to a unit (JOB_END and FENCE among them) are
  not counted, nor is context 0. Let R(t) be the number of counted retires up to cycle t, rising
  linearly between two retires. The rate of a window of W cycles from cycle t is (R(t + W - 1) - R(t - 1)) / W, and the
  figure is the percentage by which the rate of the 5,000 cycles from the abort is below the rate of
  the 5,000 cycles before it. R at the end of the later window needs the first retire after it, so
  the check waits for that retire, for at most another window. The test fails above 1 %. A plain count of retires in a window changes
  by one retire, above 1 % here, with the phase of the window, so it is printed but not checked;
- no pause during the kill. From the abort to ``kill_done``, the longest run of cycles in which the
  scoreboard's bind request waits for the memory manager (``bind_valid`` high, ``bind_ready`` low)
  and the longest gap without a counted retire must not exceed their longest values in the 5,000
  cycles before the abort. The bind port is watched as well as the retires, because with the MAU
  busy a stall of the memory manager hides behind the queued MAU offers. The test also prints the
  counted retires of every context in steps of 100 cycles from 1,000 cycles before the abort to
  2,000 after it;
- every page back: once all 45 jobs are done, context 1 runs a job that declares all 2,048 pages,
  which is admitted only if no page or reservation of context 0 was kept.

We ran the test in Verilator. It takes 48,787 cycles and passes. Every record and result matched the
model, and the job of all 2,048 pages was admitted. The victim has written 119 handles, so its
sweep takes 119 steps.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - limit
   * - ``page_release_cycles``, abort to ``kill_done``
     - 344 cycles
     - 5,000
   * - ``fault_record_cycles``, abort to the fault record
     - 367 cycles
     - 5,000
   * - ``others_retire_rate``, drop after the abort
     - -3.72 % (0.0141 to 0.0146 per cycle, 70 to 74 retires)
     - 1 %
   * - ``kill_bind_wait``, longest bind wait during the kill
     - 0 cycles
     - 0 (the longest before the abort)
   * - ``kill_retire_gap``, longest gap without a retire during the kill
     - 99 cycles
     - 117 (the longest before the abort)

The rate rises after the abort because the eleven waiting jobs are admitted into the freed pages
together and their LOADs retire beside the MAU chains, and because four jobs leave the MAU without
an offer in part of the cycles before it. With chains of 24 operations the MAU had an offer waiting
in 99 % of the cycles before the abort too, and the rate still rose by 26 %, so most of the rise is
the LOADs of the admitted jobs.

The bind port did not wait at all, before or during the kill, because the memory manager takes
micro-operations into a queue of four ahead of its bind stepper. The sweep still takes every other
step while the other contexts bind, so their binds take longer during the kill, but the queue hides
that from the port. A stall of the control pipeline now shows at the port only once it lasts long
enough to fill the queue. With a single register in place of the queue, the port waited 4 cycles
during the kill against 1 before, and the check failed. Two loads that we tried earlier and did not
commit (chains of 16 and 24 operations) failed the check on the earlier memory manager, and with
chains of 24 the retire gap during the kill (110 cycles) was also longer than any in the 5,000
cycles before (89), so the retire gap check depends on the load as well as on the memory manager.

Pause during a kill
~~~~~~~~~~~~~~~~~~~

In the earlier form of this test the other contexts retired one micro-operation in the 434 cycles
from the abort to ``kill_done``, against about five at their rate before. We counted, in steps of 50
cycles around the kill, the handshakes and waits on the issue ports of the units, on the dispatch,
bind and reservation ports and on the step sources of the memory manager's control pipeline.

The memory manager's sweep of context 0 dropped the last references of 119 versions at up to one per
cycle, while the release engine returns a 16-page version in two blocks. The release queue filled, and
the control pipeline was closed to every context for 105 of the first 250 cycles of the kill. Binds
and retires of the other contexts waited, and the versions freed by their retires queued behind
those of context 0, so their next in-place writers could not be charged in that time. We found no
other unit that held work of the other contexts during the kill, but we looked only at these ports,
and the streamer had no traffic in this test.

The sweep now waits while more than two versions are queued for release, and the steps of the other
contexts keep their turns. With the reworked load, the same build without this change gives a
longest bind wait of 29 cycles during the kill against 15 before, and fails ``kill_bind_wait``. The
other figures of that run were 437 cycles to ``kill_done``, 490 to the fault record and the same
retire counts, because the queued MAU offers cover the stall. The change costs the release 54
cycles. With it, ``top_contain_release`` measures 279 cycles from the abort to the waiting job's
parameter fetch, and the other contexts took 13,168 cycles with the fault against 13,475 in a
fault-free run in which context 0 kept working.

Shared twiddle fills and poisoned pages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``top_contain_shared_fill`` both contexts use one prime and one table, and both loads finish
within about 100 cycles of the doorbells, so both transforms have asked for the table when context 0
is aborted 400 cycles after the first table burst. A kill that dropped the binding of context 1 would
show as a second fill of the table. We count the bursts to the table with ``watch``.

An error response on a fill completes each bound transform with ``ST_BUSERR``, which the scoreboard
turns into ``LMF_FAULT_TWIDDLE`` for the NTT port, as the fault code table of the interface
specification gives for an error response on a twiddle table fill.

In ``top_contain_twiddle_uncorr`` (``twiddle_uncorr_case``) contexts 0 and 1 each load a limb and
transform it forward with one prime and one table, and key reads take 600 to 700 cycles, so both
transforms have asked for the table before its fill completes. As the slot's ``tw_slot_ready`` rises,
the harness inverts bits 40 and 41 of the RAM row of beat 1, the pair that the streamer's unit test
uses for an uncorrectable word. The
harness follows the bindings at the twiddle ports of the NTT unit and the streamer (a request joins
the slot named by its ``tw_rsp_slot`` and leaves it at ``tw_release_valid``), and counts reissues on
``ntt_iss_retry`` and ``ST_TWIDDLE`` completions per context. Following the fault table of the
interface specification, we expect both contexts bound at the flip, one reissue of each transform,
one more fill of the table (two table bursts in all), no fault record and no error log entry, and both
results equal to the model's. ``top_contain_twiddle_uncorr_twice`` flips the refill as well, so both
reissues fail and both contexts must fault with ``LMF_FAULT_TWIDDLE``.

The NTT unit completes a transform that read an uncorrectable twiddle word with ``ST_TWIDDLE``,
which the scoreboard retries once like ``ST_RESIDUE`` and turns into ``LMF_FAULT_TWIDDLE`` when the
reissue fails the same way. A residue failure of the reissue still gives ``LMF_FAULT_RESIDUE``.

We ran both in Verilator, together with ``top_retry_inplace``, ``top_retry_second``,
``top_contain_shared_fill`` and ``top_ext_product_1024``, and all six passed. In
``top_contain_twiddle_uncorr`` both contexts were bound at the flip, each transform completed once
with ``ST_TWIDDLE`` and was reissued once, the table was read in two bursts and both results matched,
in 10,990 cycles. In ``top_contain_twiddle_uncorr_twice`` each context saw two ``ST_TWIDDLE``
completions and one reissue, both contexts faulted with ``LMF_FAULT_TWIDDLE`` (0x0D) in the record
and in ``CTX_STATUS``, and both ran correctly after the clear, in 9,521 cycles.

In ``top_contain_poison_refill`` context 1 declares the whole scratchpad, so its LOADs are given the
page that context 0 left with poison. The patrol report is seen at the ports only as the
``scrub_err_valid`` net of ``lmf_top``, so the test checks that it named the page at least once
between the fault clear and context 1's record, and that no fault followed.

Kills beside held bursts
~~~~~~~~~~~~~~~~~~~~~~~~

These tests are generated by ``dv/top/common/kill_cases.py`` and ``kill2_cases.py``. They run at 16
lanes and 256 pages (2,048 for the nine kills) with a fixed latency of 20 cycles on both masters and
no backpressure, and chosen reads are held with ``hold`` or ``hold_key`` for longer than the 5,000
cycles in which the interface specification (Faults and abort, step 3) returns a faulted context's
pages. Admission is seen at the ports as the first read of the job's parameter block, so a figure
that ends at admission also contains the parameter fetch issue.

- AUTO_COEF sweep. An operation that a kill stops must leave nothing behind in the permutation unit.
  Context 4's ``AUTO_COEF`` is the unit's next operation after context 9's killed one, because context
  4 is rung only after context 9's LOAD has begun. Each round also writes ``FAULT_CLEAR`` to context 9.
- Queue head. Context 2 reserves 240 pages (all but one N = 1,024 limb) and loads a limb whose reads
  are held 12,000 cycles, followed by 56 NOPs and a STORE. Context 3 declares 32 pages, so it waits
  at the head of the admission queue, and context 5 waits behind it. Context 3 is then aborted.
- Four held kills. Contexts 1, 4, 7 and 10 each load a limb, negate it and load a second limb behind a
  FENCE, whose reads are held 16,000 cycles (48 pages each). Context 0 runs a chain of 200 dependent
  ``ADD`` throughout. Context 13 queues a job of 208 pages, which fits only with every victim's pages
  back. The four ``ABORT`` writes come back to back 7,500 cycles after the victims are rung, so the
  5,000-cycle window before them holds the retires of context 0 alone.
- Watchdog during a drain. Context 6 is aborted while its LOAD is held 15,000 cycles. Context 8
  declares 160 pages and has a budget of 3,000 cycles against eight transform round trips. Context 12
  queues a job of 200 pages. The expiry is at most the budget after context 8's parameter fetch, so
  the page figure is taken from that fetch with a limit of the budget plus 5,000 cycles.
- Full window. Context 7 maps two limbs and stays in RUN, because its JOB_END is never rung.
  Contexts 1 to 4 each dispatch a LOAD whose first burst is held 8,000 cycles and seven in-place
  ``NEG`` behind it, eight window entries each, so the 32-entry window is full. Context 5 is
  admitted with 16 pages and its LOAD waits for a slot (a guard sees no burst of it). Context 6
  queues a job of 128 pages, which fits only with the pages of both, and contexts 5 and 7 are then
  aborted back to back. Neither has a burst on the bus, so both records are held to 5,000 cycles.
- Held loads beside a live job. Context 15 first runs a job of 224 pages (LOAD and STORE of one
  limb) on the idle block. Contexts 0 to 3 then each load a limb, negate it and, behind a FENCE,
  load a third limb whose first burst is held 6,000 cycles (48 pages each). Once the four held
  reads are out, context 15 queues the same job again, and the four aborts follow back to back.
  The job's time runs from the first read of its parameter block to the address handshake of its
  record in both runs. A job's throughput is the inverse of that time, so the 1 % allowed on the
  other contexts' throughput is applied as at most 1 % more time than alone.
- Mixed causes. Context 0 runs a chain of 240 dependent ``ADD``. Contexts 10, 11 and 8 load a limb
  and, behind a FENCE, a limb held 14,000 cycles. Context 12 maps two limbs and stays in RUN.
  Context 9 loads a limb whose reads memory answers after 8,000 cycles, the first with SLVERR.
  Context 8 has a budget of 8,200 cycles, so it expires just after the SLVERR. Contexts 10 to 12
  are aborted 100 cycles after context 8 is seen in KILL. Context 13 queues a job of 112 pages,
  which needs the pages of contexts 8 and 9, and context 14, behind it, a job of 96 pages, which
  needs those of the three aborted contexts. The rate windows of context 0 meet where context 9 is
  first seen in KILL, and the 5,000 cycles before it hold no work of the victims. Each waiter's
  admission is taken from the events that bound its faults: the SLVERR's read address plus
  its latency, the watchdog's parameter fetch plus the budget, and the last abort.
- Ring reads held. Context 0 first runs ``LOAD``, 100 in-place ``NEG`` and ``STORE`` on the idle
  block, timed from its doorbell to its record. Context 5 maps three limbs and stays in RUN with no
  burst. Context 13 fetches its job while that fetch is held 400 cycles, and ``HALT`` is set while
  the fetch is in flight, so its JOB_BEGIN is kept on chip. Contexts 1 and 2 take the first 16
  descriptors of a 19-descriptor job, and the fetch of the other three is held 16,000 cycles.
  Contexts 3 and 4 are admitted after them, and their parameter block reads are held as long. Four
  ring reads are then out, as many as the ring IDs. Context 13 is let go, queues a job of 176 pages
  that fits only with the pages of contexts 1 to 4, and is halted again, so that its admission reads
  as PARAM in ``CTX_STATUS`` whether or not its parameter fetch can be issued. Contexts 1 to 5 are
  aborted back to back, and context 0's same chain is rung once context 13 reads PARAM. It fits
  beside context 13, so it does not wait for admission.
- Twiddle fills held. Context 0 runs two forward and inverse round trips at N = 1,024 on its own
  prime on the idle block, timed from its parameter fetch to its record, and ``TW_INVAL`` is written
  so that its later run starts from cold tables as well. Context 1 (N = 1,024) and context 2
  (N = 2,048) each load a limb and transform it on a table of its own, whose reads are held 16,000
  cycles. Context 2 is rung once the first burst of context 1's table is seen, and context 3 once
  that of context 2's is seen, so both twiddle slots wait for held fills. Context 3 transforms a
  limb on a fourth table, so its transform waits and it has no burst of its own. The three are
  aborted back to back and context 0's same job is rung at once.
- Nine kills. Six contexts each map two limbs and then, 60 times over, write one handle with an
  ``ADD``, another with a ``LOAD`` and free both. Nine contexts each map one limb per handle on
  handles spread from 0 to 255, twelve or eleven handles each, so that they hold every page the busy
  contexts leave (1,664 of 2,048), and stay in RUN. Context 13 queues a job of 1,664 pages, which
  fits only with every victim's pages back. The nine ``ABORT`` writes come 19,000 cycles after the
  busy contexts are rung, when the 5,000 cycles before them hold the busy contexts' retires alone,
  and the retires of context 13 are left out of the count. Seven contexts are left beside the
  nine, and one of them must wait for the pages, so six are busy. Every victim's
  pages are back by the waiting job's admission, which is held to 5,000 cycles from the last abort.
  A victim aborted earlier is therefore held to a bound up to 40 cycles (the span of the abort
  writes) longer than its own.

The specification gives no bound on the record of a context that has no burst to drain, so the
queue head tests hold it to the same 5,000 cycles. It also does not say when an abort or an expiry
reaches the context. The tests rely instead on jobs whose JOB_END cannot retire before their held
reads return.

The specification does not say when an error response on a data read becomes a fault of its
context. When the other bursts of the failing limb are held longer than the one with SLVERR,
context 9 reads END until the last of them returns. The mixed test therefore answers every burst
of that limb after the same 8,000 cycles, so the SLVERR's read address plus its latency bounds the
fault.

We first ran the three tests in Verilator on the tree before the kill and DMA table mends that they
led to. All three failed, and each run took under 3 s of wall time.

.. list-table::
   :header-rows: 1

   * - test
     - figure
     - measured
     - limit
   * - ``top_kill_full_window``
     - ``waiter_admitted_after_abort``
     - 7,456 cycles (fails)
     - 5,000
   * - ``top_kill_full_window``
     - ``victim_record_after_abort``, context 5
     - 7,438 cycles (fails)
     - 5,000
   * - ``top_kill_full_window``
     - ``holder_record_after_abort``, context 7
     - 7,708 cycles (fails)
     - 5,000
   * - ``top_kill_held_loads_live``
     - ``live_admitted_after_last_abort``
     - 812 cycles
     - 5,000
   * - ``top_kill_held_loads_live``
     - ``live_job_beside_kills`` against ``live_job_alone``
     - 4,796 against 720 cycles (fails)
     - 727 (1 % over)
   * - ``top_kill_mixed_causes``
     - ``watchdog_kill_seen``
     - 8,316 cycles (fails)
     - 8,250
   * - ``top_kill_mixed_causes``
     - ``first_admitted_after_slverr`` and ``_after_watchdog``
     - 8,386 and 8,340 cycles
     - 13,064 and 13,200
   * - ``top_kill_mixed_causes``
     - ``last_admitted_after_last_abort``
     - 758 cycles
     - 5,000
   * - ``top_kill_mixed_causes``
     - ``runner_retire_rate``
     - 3.30 % lower (fails)
     - 1 %

In the full window test the waiter and both records wait until the held reads of contexts 1 to 4
return, although neither victim has a burst of its own. In the held loads test the live job is
admitted in time, but its record waits until the victims' held reads return. Every other check of
the two tests passed, among them every result and exactly one record per victim. In the mixed test
the watchdog's kill reaches context 8 116 cycles after its count reaches the budget (word 4 of its
record reads 8,316), while the kill of context 9 is under way. Its pages and the aborted
contexts' still came back in time.

We first ran the ring, twiddle and nine kill tests in Verilator with ``JOBS=2 dv/scripts/run_all.sh``
on the tree before the ring IDs of each context, the freeing of abandoned twiddle slots and the
sweep of written handles. The nine kill test passed and the other two failed.

.. list-table::
   :header-rows: 1

   * - test
     - figure
     - measured
     - limit
   * - ``top_kill_ring_held``
     - ``waiter_admitted_after_last_abort``
     - 786 cycles
     - 5,000
   * - ``top_kill_ring_held``
     - ``quiet_record_after_abort``
     - 14,178 cycles (fails)
     - 5,000
   * - ``top_kill_ring_held``
     - ``runner_job_beside_kills`` against ``runner_job_alone``
     - 25,617 against 12,242 cycles (fails)
     - 12,364 (1 % over)
   * - ``top_kill_twiddle_held``
     - ``waiting_record_after_abort``
     - 807 cycles
     - 5,000
   * - ``top_kill_twiddle_held``
     - ``live_job_beside_kills`` against ``live_job_alone``
     - 18,003 against 4,192 cycles (fails)
     - 4,233 (1 % over)
   * - ``top_kill_nine_busy``
     - ``pages_back_after_last_abort``
     - 2,667 cycles
     - 5,000
   * - ``top_kill_nine_busy``
     - ``last_record_after_last_abort``
     - 2,669 cycles
     - 5,000
   * - ``top_kill_nine_busy``
     - ``busy_retire_rate``
     - 0.03 % lower
     - 1 %

In the ring test the four held ring reads take every ring ID. The pages come back in time, but the
fifth context's record is written only once the held reads return, and the running context's
descriptor fetch, parameter fetch and record wait for them too. Its job takes its usual time once
they are back (word 4 of its record reads 11,963 cycles against 11,938 alone). In the twiddle test
the live job's parameter block is read 45 cycles after the aborts, but its record comes about 3,600
cycles after the two held fills have returned, so its transforms wait for the twiddle slots that the
dead fills hold. Every other check of the two tests passed, among them one record per victim and the
live context's result. In the nine kill test the kills took about 300 cycles each. The busy
contexts retire about 98 operations in each 5,000-cycle window, so one retire more or less is about
1 % of the rate, and the rate check has no margin for the phase of the windows.

On the present tree all six kill tests of these two tables pass except the retire rate of
``top_kill_mixed_causes``. The README's measured results give their present figures.

Memory manager lanes
~~~~~~~~~~~~~~~~~~~~

The unit test ``mmu_lanes`` drives ``lmf_mmu_top`` alone (128 pages, 64 lanes, four pages per limb)
and times binds and retires so that a bind step and a retire step on one version enter the control
pipeline's bind and release lanes in the same cycle. It was written from the unit boundaries note
and the testbenches of the other ``mmu`` tests, without reading the RTL.

The ports do not show when a step enters its lane, so we take the entry cycles from the documented
timing. A bind step enters the bind lane 4 cycles before its ``bound_valid`` (unit boundaries
note), and a retire step enters the release lane in the cycle after its pulse when no deferred drop
or sweep step is ahead of it (protocol model note, Control pipeline model). The test first binds
one STORE on the idle unit, which is bound 5 cycles after its transfer, so the two steps meet when
the retire pulse comes at the edge of the bind transfer. Every case is then run with the retire
pulse from 4 cycles before to 4 cycles after that edge, so that a design whose lane latencies
differ from the documented ones by up to 4 cycles is still met in one of the nine runs. The log
prints each run's bind, bound and retire edges and the two entry cycles, and the test fails unless
every case met in at least one run.

A reference model in the testbench keeps the latest and committed word of every handle, a count
per version and the pages of every version. The test checks:

- after every edge, that ``free_pages`` is never above the pages that no model version holds, so no
  page returns while a reference remains;
- once the unit is quiet, that ``free_pages`` equals the model's count, and that the owner lookup
  gives the model's owner, context and committed bit for the pages of every version of the case
  (for every page after the nine runs of each case);
- every source translation against the pages of the version that the model bound, every
  destination allocation against pages that no live version holds, and every bind result against
  the model's mapping;
- every reservation answer against the model's page count and the context's peak, with no
  ``flt_valid`` or ``fatal``.

.. list-table::
   :header-rows: 1

   * - case
     - bind step
     - retire step beside it
     - result required
   * - commit, source
     - STORE of h (increment of v)
     - commit of v's writer, which drops the old committed v0 to zero
     - v0's pages return, v stays, the STORE translates to v's pages
   * - discard, source
     - STORE of h (increment of v)
     - discard of v's writer, so the count goes from 2 to 2
     - v stays until the STORE retires and a FREE of h drops the latest word
   * - reader, source
     - STORE of h
     - retire of the last older reader of v, v mapped by the latest word alone
     - v stays until a FREE of h and the new reader's retire
   * - reader, source, commit
     - STORE of h
     - retire of an older reader of a committed v
     - the new reader translates to v's pages
   * - replace, reader
     - LOAD of h, which sends the latest word's reference to the committed v to the deferred drop
       queue
     - retire of a reader of v
     - v keeps its committed reference until the new writer commits
   * - replace, last reader
     - LOAD of h with v mapped by the latest word alone
     - retire of the last reader of v
     - the later of the deferred drop and the retire releases v
   * - free, commit
     - FREE of h
     - commit of h's writer, which drops v0 to zero
     - v0 returns, v stays until the FREE retires, a later STORE of h is refused as unmapped
   * - free, discard
     - FREE of h
     - discard of h's writer, so both lanes drop v's last two references
     - v returns, the committed v0 stays until the FREE retires
   * - source, replace
     - STORE of h, and LOAD of h in the next cycle, with v mapped by the latest word alone
     - retire of the last older reader of v
     - the increment lands before the deferred drop, and v stays until the STORE retires

Longer parts follow. In the waves, eight micro-operations (LOAD, STORE, COPY, ADD and FREE
on a pair of handles) are bound back to back while the eight of the wave before retire one per
cycle beside them, with the retires starting 0 to 3 cycles after the binds, 20 waves for each
start (640 micro-operations). Writers commit in program order and one in eight is discarded. Every
source is mapped at its point in program order, because a refused bind faults its context and
nothing younger of that context issues (see ``mmu_failed_bind`` below). Then a job release and a
kill of one context holding eight committed limbs (the kill also with a bound writer and reader,
discarded after it starts) run beside 24 waves of another context, and every page of the first
must come back while the second's versions stay. Both are then run again beside a stream of LOADs
of one handle of the other context, each retired with commit as soon as it is bound, with up to 16
in flight. Every LOAD replaces the version before it, so the release lane takes a deferred drop
and a retire step per LOAD, and the deferred drops go ahead of the sweep. The release and the kill
must each end within the 5,000 cycles in which the specification returns a faulted context's
pages. The bound checkers of ``sva.f`` run in the Verilator build.

.. list-table::
   :header-rows: 1

   * - figure
     - Verilator
     - Icarus
   * - runs whose two steps met in one cycle, one per case at the calibrated offset
     - 9 of 81
     - 9 of 81
   * - job release beside the other context's waves, transfer to ``jrel_done``
     - 314 cycles
     - 343 cycles
   * - kill beside them, start to ``kill_ack``
     - 358 cycles
     - 338 cycles
   * - job release and kill beside the LOAD stream
     - 773 and 772 cycles (301 and 299 LOADs)
     - 774 and 773 cycles (301 and 299 LOADs)
   * - simulated cycles, simulation time
     - 31,062, 1 s
     - 32,017, 15 s

The two simulators draw different random waves from the same seed, so their figures differ. All
checks passed in both.

The test does not cover a double error in a control RAM found by both lanes in one cycle, because
the ports give no way to make one. Nor can it choose version numbers, so whether the other
context's binds during a sweep (40 to 301) reach every bank of the counts is not known.

``mmu_failed_bind`` checks that a bind refused for an unmapped source leaves its destination as it
was (a COPY and an ADD into unmapped handles, and a COPY into a committed one, each followed after
its result by a STORE of the destination). It fails and is listed in ``dv/known_failing.txt``. The
STOREs of the two unmapped destinations are bound, and the STORE of the committed one is bound to a
version without pages, whose translation fails. No page is lost, and a job release afterwards
returns every page.

Status
------

The table gives 16-lane top-level tests with their shared build, the cycle count of the last script
and the result in a run of ``bash .ci/run`` on a clean clone of an earlier tree (eight cores,
``JOBS=8``, with other builds on the host). ``top_regs``, ``top_reset`` and ``top_first_read`` also
run in Icarus, which simulates the 16-lane block at about 40 cycles a second. The tests added since
(``top_bfv_mul_1024``, ``top_bfv_mul_4096``, ``top_rand_init_*``) are not in the table, and cycle
counts of tests changed since may differ. The four tests of the multiply over several primes were
run alone on this tree, on a loaded eight-core host. The jobs of the first three took 548,573,
785,030 and 1,564,361 cycles from admission to JOB_END, and the simulations of all four 153, 212,
418 and 56 s of CPU time (384, 457, 878 and 58 s of wall time). In the two-core run of the tree before them (see CI time below) all 157 test
runs passed, and ``dv/known_failing.txt`` was empty.

.. list-table::
   :header-rows: 1

   * - test
     - lanes x pages
     - cycles
     - result
   * - ``top_abort``
     - 16 x 256
     - 8,846
     - pass in Verilator
   * - ``top_abort_key``
     - 16 x 256
     - 13,314
     - pass in Verilator
   * - ``top_addr_window``
     - 16 x 256
     - 3,838
     - pass in Verilator
   * - ``top_bfv_mod_switch_1024``
     - 16 x 2,048
     - 32,919
     - pass in Verilator
   * - ``top_bfv_mod_switch_4096``
     - 16 x 2,048
     - 54,898
     - pass in Verilator
   * - ``top_bfv_mul_l2_4096``
     - 16 x 2,048
     - 578,878
     - pass in Verilator
   * - ``top_bfv_mul_l3_4096``
     - 16 x 2,048
     - 815,404
     - pass in Verilator
   * - ``top_bfv_mul_depth2_4096``
     - 16 x 2,048
     - 1,594,712
     - pass in Verilator
   * - ``top_bfv_mul_limits_1024``
     - 16 x 2,048
     - 213,265
     - pass in Verilator
   * - ``top_blind_rotate_1024``
     - 16 x 2,048
     - 57,135
     - pass in Verilator
   * - ``top_blind_rotate_2048``
     - 16 x 2,048
     - 57,657
     - pass in Verilator
   * - ``top_blind_rotate_corner_1024``
     - 16 x 2,048
     - 72,619
     - pass in Verilator
   * - ``top_bootstrap_1024``
     - 16 x 2,048
     - 537,928
     - pass in Verilator
   * - ``top_ckks_chain_2048``
     - 16 x 2,048
     - 201,789
     - pass in Verilator
   * - ``top_ckks_levels_chain_2048``
     - 16 x 2,048
     - 247,177
     - pass in Verilator
   * - ``top_cmult_1024``
     - 16 x 2,048
     - 63,066
     - pass in Verilator
   * - ``top_cmult_4096``
     - 16 x 2,048
     - 113,384
     - pass in Verilator
   * - ``top_cmult_d1a3_2048``
     - 16 x 2,048
     - 104,301
     - pass in Verilator
   * - ``top_cmult_d2a2_2048``
     - 16 x 2,048
     - 125,252
     - pass in Verilator
   * - ``top_cmux_1024``
     - 16 x 2,048
     - 56,746
     - pass in Verilator
   * - ``top_cmux_2048``
     - 16 x 2,048
     - 71,646
     - pass in Verilator
   * - ``top_contain_abort``
     - 16 x 256
     - 9,950
     - pass in Verilator
   * - ``top_contain_data_read``
     - 16 x 256
     - 9,732
     - pass in Verilator
   * - ``top_contain_data_write``
     - 16 x 256
     - 10,666
     - pass in Verilator
   * - ``top_contain_key_read``
     - 16 x 256
     - 9,892
     - pass in Verilator
   * - ``top_contain_poison_refill``
     - 16 x 256
     - 59,063
     - pass in Verilator
   * - ``top_contain_release``
     - 16 x 2,048
     - 50,185
     - pass in Verilator
   * - ``top_contain_release_busy``
     - 16 x 2,048
     - 51,692
     - pass in Verilator
   * - ``top_contain_shared_fill``
     - 16 x 2,048
     - 10,424
     - pass in Verilator
   * - ``top_contain_throughput``
     - 16 x 2,048
     - 75,453
     - pass in Verilator
   * - ``top_contain_twiddle_uncorr``
     - 16 x 2,048
     - 9,133
     - pass in Verilator
   * - ``top_contain_twiddle_uncorr_twice``
     - 16 x 2,048
     - 7,664
     - pass in Verilator
   * - ``top_contain_uncorr``
     - 16 x 256
     - 10,174
     - pass in Verilator
   * - ``top_contain_uncorr_stored``
     - 16 x 256
     - 10,242
     - pass in Verilator
   * - ``top_contain_watchdog``
     - 16 x 256
     - 10,023
     - pass in Verilator
   * - ``top_ext_product_1024``
     - 16 x 2,048
     - 36,025
     - pass in Verilator
   * - ``top_ext_product_2048``
     - 16 x 2,048
     - 40,900
     - pass in Verilator
   * - ``top_first_read``
     - 16 x 256
     - 4,454
     - pass in Verilator, pass in Icarus
   * - ``top_followup_admit``
     - 16 x 256
     - 15,388
     - pass in Verilator
   * - ``top_free_hazard``
     - 16 x 256
     - 12,669
     - pass in Verilator
   * - ``top_keyswitch_1024``
     - 16 x 2,048
     - 59,379
     - pass in Verilator
   * - ``top_keyswitch_4096``
     - 16 x 2,048
     - 94,542
     - pass in Verilator
   * - ``top_keyswitch_d1a3_2048``
     - 16 x 2,048
     - 83,287
     - pass in Verilator
   * - ``top_keyswitch_d1a3_4096``
     - 16 x 2,048
     - 141,574
     - pass in Verilator
   * - ``top_keyswitch_d2a2_2048``
     - 16 x 2,048
     - 103,253
     - pass in Verilator
   * - ``top_keyswitch_d2a2_4096``
     - 16 x 2,048
     - 178,324
     - pass in Verilator
   * - ``top_keyswitch_d3a1_2048``
     - 16 x 2,048
     - 86,674
     - pass in Verilator
   * - ``top_keyswitch_d3a1_4096``
     - 16 x 2,048
     - 143,780
     - pass in Verilator
   * - ``top_keyswitch_levels_2048``
     - 16 x 2,048
     - 183,678
     - pass in Verilator
   * - ``top_lwe_keyswitch_1024``
     - 16 x 2,048
     - 30,813
     - pass in Verilator
   * - ``top_lwe_keyswitch_2048``
     - 16 x 2,048
     - 32,221
     - pass in Verilator
   * - ``top_mixed_stream``
     - 16 x 2,048
     - 110,973
     - pass in Verilator
   * - ``top_mod_lower_1024``
     - 16 x 2,048
     - 27,124
     - pass in Verilator
   * - ``top_mod_lower_4096``
     - 16 x 2,048
     - 30,970
     - pass in Verilator
   * - ``top_mod_raise_1024``
     - 16 x 2,048
     - 33,105
     - pass in Verilator
   * - ``top_mod_raise_4096``
     - 16 x 2,048
     - 56,371
     - pass in Verilator
   * - ``top_mul_rate``
     - 16 x 2,048
     - 15,206
     - pass in Verilator (known failing in the earlier run)
   * - ``top_pack_1024``
     - 16 x 2,048
     - 109,648
     - pass in Verilator
   * - ``top_pack_2048``
     - 16 x 2,048
     - 168,342
     - pass in Verilator
   * - ``top_perm_raw``
     - 16 x 256
     - 13,243
     - pass in Verilator
   * - ``top_quota_wait``
     - 16 x 256
     - 17,696
     - pass in Verilator
   * - ``top_regs``
     - 16 x 256
     - 10,817
     - pass in Verilator, pass in Icarus
   * - ``top_rescale_1024``
     - 16 x 2,048
     - 41,436
     - pass in Verilator
   * - ``top_rescale_4096``
     - 16 x 2,048
     - 54,898
     - pass in Verilator
   * - ``top_reset``
     - 16 x 256
     - 14,124
     - pass in Verilator, pass in Icarus
   * - ``top_retry_inplace``
     - 16 x 256
     - 15,645
     - pass in Verilator
   * - ``top_retry_second``
     - 16 x 256
     - 11,173
     - pass in Verilator
   * - ``top_rotate_1024``
     - 16 x 2,048
     - 58,099
     - pass in Verilator
   * - ``top_rotate_4096``
     - 16 x 2,048
     - 94,137
     - pass in Verilator
   * - ``top_rotate_d1a3_2048``
     - 16 x 2,048
     - 91,143
     - pass in Verilator
   * - ``top_rotate_d2a2_2048``
     - 16 x 2,048
     - 105,609
     - pass in Verilator
   * - ``top_sample_extract_1024``
     - 16 x 2,048
     - 28,137
     - pass in Verilator
   * - ``top_sample_extract_2048``
     - 16 x 2,048
     - 29,420
     - pass in Verilator
   * - ``top_sample_extract_corner_1024``
     - 16 x 2,048
     - 28,157
     - pass in Verilator
   * - ``top_sequence_fault``
     - 16 x 2,048
     - 5,318
     - pass in Verilator
   * - ``top_twiddle_rewrite``
     - 16 x 256
     - 17,923
     - pass in Verilator
   * - ``top_upset_campaign_1``
     - 16 x 2,048
     - 214,236
     - pass in Verilator (known failing in the earlier run)
   * - ``top_upset_campaign_2``
     - 16 x 2,048
     - 213,444
     - pass in Verilator
   * - ``top_upset_campaign_3``
     - 16 x 2,048
     - 202,512
     - pass in Verilator
   * - ``top_upset_campaign_4``
     - 16 x 2,048
     - 218,447
     - pass in Verilator (known failing in the earlier run)

A few figures from these runs:

- a forced or write-port residue failure costs one reissue, 4 cycles after the failed completion
  (``top_retry_inplace``);
- the cycle count of the fault record (admission to kill) is 501 to 661 for a failed LOAD, ``MUL`` or
  ``KEY_LOAD``, and 804 for the watchdog against a budget of 800 (``top_contain_*``);
- up to 16 bursts of the faulted context are open at once before its record, and none when the record
  is written;
- a job over its quota gets its record 114 cycles after its doorbell while three jobs wait
  (``top_quota_wait``);
- the pages of a context holding 1,904 of 2,048 pages are back in use 277 cycles after its abort
  (``top_contain_release``), and the other contexts' work takes 12,989 cycles alone and 13,178
  with the fault (``top_contain_throughput``, over its 1 % limit).

``top_keyswitch_levels_65536`` has a ``full_size`` file and runs under ``make top-target`` with
the two target tests. Its script generates in about 12 s, and its key memory image holds 50 MB. We
ran it once with ``CXX_OPT=-O1`` on a loaded host: the 256-lane build took 945 s with two compile
jobs, and the simulation 2,237 s at about 480 cycles a second. It passed, with 1,063,823 cycles
from admission to record (1,086,258 in all) and all 40,960 output beats matching the model. Most of
the time is the 106 key and table limbs of 4,096 beats each under the harness's random key
latency and backpressure. The runner's 20-minute limit would have stopped it, so
``make top-target`` now gives its tests an hour.

The 256-lane target tests run under ``make top-target`` and are not part of ``make test``, because
their build is long. At 2,048 pages the build took 1,148 s on six cores shared with other jobs, and
the two runs 147 s and 130 s. ``top_target_ntt`` passed (4,692 cycles cold and 4,719 prefetched
against 4,800), and ``top_target_mul`` passed with 276.87 cycles a product against 284.

The tests ``top_contain_release_busy``, ``top_contain_twiddle_uncorr`` and
``top_contain_twiddle_uncorr_twice`` came later and were not part of that run. They were run on
their own, and their results are given in their sections above.

The rows of ``top_ckks_levels_chain_2048``, ``top_cmult_d1a3_2048``, ``top_keyswitch_levels_2048``
and ``top_rotate_d1a3_2048`` come from a later run of 30 tests with ``JOBS=2`` on a loaded host,
after guarded entries were added to the expander: every ``top_keyswitch_*``, ``top_cmult_*``,
``top_rotate_*``, ``top_rescale_*``, ``top_bfv_mul_*`` and ``top_upset_campaign_*`` test,
``top_ckks_chain_2048``, ``top_mixed_stream``, ``top_sequence_fault`` and the ``cmd`` unit test
passed. The four new tests took 179 s, 72 s, 143 s and 57 s to simulate. In
``top_keyswitch_levels_2048`` the three switches take 149,549 cycles from admission to record, and
in ``top_ckks_levels_chain_2048`` the five commands with their loads and stores take 213,047.

The 160 store lines of sequences 25 to 27 lengthen the microcode load at the start of every
top-level test by about 6,900 cycles. That shifts the random latencies and backpressure of the
memory models against the jobs, so cycle counts and campaign tallies move although no operation
changes. Against the tree before these sequences, ``top_keyswitch_d2a2_2048`` took 77,275 cycles
from admission to record instead of 76,316, and ``top_upset_campaign_1`` and ``_4`` caught 226 and
219 live lane upsets instead of 225 and 223, all of them.

The following top-level tests have not landed:

- an under-declared peak, and twiddle tables rewritten across two contexts;
- error responses on ring bursts, and a full completion ring;
- the BFV multiply;
- ``BCONV``, ``RDIV``, ``QREM``, ``SADD`` and ``SMUL`` as raw micro-operations at the top level.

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
     - 2,695 (1,641, 1,054)
     - 681
     - 0
   * - ``modadd``
     - Icarus
     - 3,376
     - 2,692 (1,623, 1,069)
     - 684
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
     - ``lmf_modadd``, two stages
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
   * - ``g_middle.result_mid_reg``, ``g_middle.pred_res_mid_reg``
     - 33, 7
     - result residue check and range check
   * - ``g_middle.q_mid_reg``
     - 32
     - modulus residue check in ``lmf_modadd``, range check in ``lmf_modsub``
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

Top-level campaign
~~~~~~~~~~~~~~~~~~

The campaign places single-bit upsets in ``lmf_top`` while a mixed job stream runs, and classes each
one by what the block did about it. It runs as four top-level tests, ``top_upset_campaign_1`` to
``top_upset_campaign_4``, each with 500 upsets, so that every run stays short. The stream and the
expected images come from ``campaign_case`` in ``dv/top/common/campaign_cases.py``, and the
injector is the module ``lmf_top_upset`` (``dv/top/common/lmf_top_upset.sv``), which the harness
instantiates from ``lmf_top_campaign.svh``. The TFHE jobs are built by ``TfheStream`` in
``cases.py``, as in ``top_mixed_stream``, except that the campaign's jobs take their selector keys
from a pool of four in key memory.

Each run has 12 contexts, each running two or three jobs of one kind, rung in a random order with
random latency and backpressure on both masters: TFHE external products and CMUX at N = 1,024
(l = 2), raw chains of ``NTT_FWD``, ``MUL``, ``NTT_INV``, ``ADD`` and ``SUB``, CKKS ``ROTATE``
of a two-prime ciphertext with key switching by one-prime digits and one special prime, and
``RESCALE`` of a three-prime ciphertext. The stream seed is 80 plus the run number and the injector seed is the run number
(``+upset_seed``), so every run is repeatable.

The injector is built only into the 16-lane, 2,048-page harness, and it does nothing until the script
says ``campaign_start``, so the other builds do not elaborate it. In that build the nets that it
forces (the scratchpad code words and the correction selects of the include files) carry
Verilator's force logic in every test. We did not measure that cost against a build without the
injector. ``top_mixed_stream`` took 44 s of CPU for its 110,973 cycles on it. The RTL is
unchanged. Registers are flipped by hierarchical assignment with the tasks of ``dv/upset/``, and the
scratchpad code word is forced on a net for one cycle.

A flip at the MAU result delay line changes the head entry of an ``lmf_fifo`` slice that may be
held, so the injector also increments ``upsets`` in the ``lmf_fifo_chk`` of that slice. The
checker then skips ``a_data_held`` for the one edge that samples the flipped entry. Its other
assertions, and every assertion of the other FIFOs, stay armed.

Sites
^^^^^

.. list-table::
   :header-rows: 1

   * - site
     - what is flipped
     - live when
     - check expected to act
   * - scratchpad read data
     - one of the 39 bits of ``ram_rdata`` of ``u_spm.g_lane[i].u_lane.g_bank[b].u_slice``, for the
       cycle the decoder reads it
     - ``read_valid_reg`` of the slice
     - SECDED correction (``out_corrected_reg`` set and the word as stored)
   * - MAU multiplier
     - any point of ``u_mau.g_lane[i].u_lane.u_mul`` but the correction select
     - the point's stage holds a word
     - residue, low-half, range, parity and valid-pair checks of the lane
   * - MAU adder
     - any point of ``u_mau.g_lane[i].u_lane.u_add`` but the correction select
     - as above
     - as above
   * - MAU result delay line
     - one of the 40 bits of the head entry of ``u_mau.u_result.u_queue.g_word[i].u_slice``
     - the queue holds a row
     - write-port recheck
   * - NTT butterfly
     - any point of the five arithmetic units and the input register of
       ``u_ntt.u_core.g_unit[u].u_first.u_bfly`` or ``u_second.u_bfly``, but the correction selects
     - the point's stage holds a word
     - checks of the butterfly's units
   * - NTT twiddle multiplier
     - any point of ``u_ntt.u_twmul.g_mul[m].u_mul`` but the correction select
     - as above
     - checks of the lane, then the butterfly's operand check
   * - NTT row twiddle multiplier
     - any point of ``u_ntt.u_twl.u_iota_mul`` but the correction select
     - as above
     - as above
   * - NTT output assembly
     - one bit of ``u_ntt.u_wbuf.out_data_reg``
     - ``out_valid_reg``
     - write-port recheck
   * - permutation network
     - one bit of ``u_perm.u_net.lanes_reg``, 51 bits per lane at 16 lanes (40 of word, residue
       and poison, and the 11-bit sign and page tag of ``LMF_PERM_TAG_W``)
     - ``valid_reg``
     - residue check of the subtractors, then the write-port recheck
   * - permutation rotator
     - one bit of ``u_perm.u_rot.lanes_reg``
     - ``valid_reg``
     - as above
   * - scaling lane
     - any point of ``u_scale.g_lane[w].u_lane`` of the include file
     - the point's stage holds a word
     - quotient identities, digit and range checks

Lane indices run over all 16 lanes, the four butterfly units, the eight twiddle multipliers and the
four scaling lanes.

Placement
^^^^^^^^^

Each of the four units (MAU, NTT, permutation, scaling) and the scratchpad has its own process in the
injector, with its own random stream derived from the seed. A process waits its gap (1,200 cycles for
the scratchpad, 50 for the MAU and 20 for the other units) and until its unit has a micro-operation
in flight, then draws a site, an instance and a point. The upset is placed in the first cycle in
which the point holds a live word, just after the rising edge, and the logic runs on from the wrong
value. A point that holds no live word within 1,000 cycles is upset all the same and counted as
idle. ``+upset_gap_spm``, ``+upset_gap_mau``, ``+upset_gap_ntt``, ``+upset_gap_perm`` and
``+upset_gap_scale`` override the gaps. The four tests set the scratchpad gap to 500 and the MAU gap
to 25, so that every run places its 500 upsets before the stream ends. The processes share the run's
budget of 500 upsets.

A unit holds at most one open upset. From the cycle of the upset, the injector follows every
micro-operation that was in flight in the unit by its window tag, as seen at the issue and completion
ports of the unit in ``lmf_top``, until all have completed, or until the one that completed with
``ST_RESIDUE`` has completed again after its reissue. The next upset of that unit is placed only
then, so each failed completion belongs to exactly one upset.

Classes
^^^^^^^

.. list-table::
   :header-rows: 1

   * - class
     - meaning
   * - corrected
     - a scratchpad upset on a live read, with the correction flag and the data as stored
   * - retried
     - a micro-operation in flight failed with ``ST_RESIDUE`` and its reissue completed clean
   * - contained
     - the reissue failed too, or a context that the upset could reach ended with a fault record
       (``LMF_FAULT_RESIDUE`` or ``LMF_FAULT_UNCORR``)
   * - idle
     - the point held no live word (a scratchpad force with no read, or no operation in flight)
   * - masked
     - a live word was flipped, no check fired, every record and result of the contexts in flight
       equals the model, and one of the masking rules below held
   * - no effect
     - as masked, but no masking rule held
   * - silent
     - no check fired, and a context in flight returned an OK record with a result that differs from
       the model
   * - uncorrected
     - a live scratchpad upset without the correction flag or with the wrong data

The script waits for every record with ``campaign_record``. A context whose record carries a fault
is counted as contained and its later records and results are skipped, because its queued jobs are
dropped. Any other fault code fails the run. ``campaign_compare`` compares each context's results with
the model, and a difference after an OK record fails the run and marks the context. ``campaign_end``
prints the table and fails the run when an upset is silent, when a scratchpad upset is uncorrected,
when fewer than 99 % of the live lane upsets (retried, contained, no effect and silent) are caught
and retried, or when fewer than 500 upsets were placed before the stream ended. Idle and masked
upsets are counted apart and are not live lane upsets.

Masking rules
^^^^^^^^^^^^^

An upset that no check caught and that left every result equal to the model is masked only when the
injector itself finds one of the rules below to hold. Any other such upset stays a live lane upset
under no effect, so an upset that should have been caught but had no visible effect still counts
against the 99 %. The run prints every masked and no-effect upset with its cycle, its point and what
the injector saw.

.. list-table::
   :header-rows: 1

   * - rule
     - decided by the injector
     - reason
   * - read only by the range check
     - the point is a bit of ``g_middle.q_mid_reg`` in one of the four adders and subtractors of a
       butterfly
     - The sum, its correction and its residue are formed from the modulus at the input, so the
       middle-stage copy feeds the range comparator and nothing else. A flipped bit either raises
       the bound, which a correct word passes, or lowers it, which can only fail a correct word and
       cause a retry.
   * - m unchanged
     - the point is a bit of ``qinv_reg`` in a Montgomery multiplier. When the word reaches stage 3
       the injector computes T qinv mod 2^32 from ``t_reg[3]`` and the unflipped qinv, and two
       cycles later finds that value in ``m_reg``
     - qinv is read only by the products that form m. Flipping bit k adds or removes
       T 2^k mod 2^32, which is zero when the low 32 - k bits of T are zero (T even for bit 31).
       With m unchanged, the later stages of the multiplier see the word as it was.
   * - tag not read outside ``AUTO_COEF``
     - the point is a tag bit (sign or page index) of ``u_perm.u_net.lanes_reg`` and ``op_coef``
       of the permutation unit is low at the upset
     - The merge reads the sign and the write buffer reads the page index only for ``AUTO_COEF``.
       For every other operation the tags are carried as zeros and dropped. The unit accepts an
       operation only when the previous one has written its last row, so ``op_coef`` at the upset
       belongs to the row that was flipped.

The rules are not applied to an upset that left a wrong result or a fault record. Such an upset is
silent or contained whatever its point.

Results
^^^^^^^

We ran ``taskset -c 2-7 dv/scripts/run_all.sh build/final dv/top/top_upset_campaign_1
dv/top/top_upset_campaign_2 dv/top/top_upset_campaign_3 dv/top/top_upset_campaign_4
dv/top/top_mixed_stream dv/top/top_ext_product_1024 dv/top/top_contain_shared_fill dv/unit/modmul
dv/unit/bfly dv/unit/mau`` on the committed RTL, and the figures below are from that run. All 13
runs passed. The CPU time is Verilator's own figure for each simulation, on a host loaded by other
builds.

.. list-table:: Upsets by site and class, four runs of 500
   :header-rows: 1

   * - site
     - corrected
     - retried
     - contained
     - idle
     - masked
     - no effect
     - silent
     - total
   * - scratchpad read data
     - 1,097
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 1,097
   * - MAU multiplier
     - 0
     - 453
     - 0
     - 0
     - 3
     - 0
     - 0
     - 456
   * - MAU adder
     - 0
     - 144
     - 0
     - 0
     - 0
     - 0
     - 0
     - 144
   * - MAU result delay line
     - 0
     - 132
     - 0
     - 0
     - 0
     - 0
     - 0
     - 132
   * - NTT butterfly
     - 0
     - 26
     - 0
     - 0
     - 4
     - 0
     - 0
     - 30
   * - NTT twiddle multiplier
     - 0
     - 14
     - 0
     - 2
     - 0
     - 0
     - 0
     - 16
   * - NTT row twiddle multiplier
     - 0
     - 2
     - 0
     - 0
     - 0
     - 0
     - 0
     - 2
   * - NTT output assembly
     - 0
     - 10
     - 0
     - 0
     - 0
     - 0
     - 0
     - 10
   * - permutation network
     - 0
     - 12
     - 0
     - 0
     - 2
     - 0
     - 0
     - 14
   * - permutation rotator
     - 0
     - 22
     - 0
     - 0
     - 0
     - 0
     - 0
     - 22
   * - scaling lane
     - 0
     - 77
     - 0
     - 0
     - 0
     - 0
     - 0
     - 77
   * - total
     - 1,097
     - 892
     - 0
     - 2
     - 9
     - 0
     - 0
     - 2,000

.. list-table:: Verdict per run
   :header-rows: 1

   * - test
     - placed
     - masked
     - live lane upsets retried
     - cycles
     - CPU time
     - result
   * - ``top_upset_campaign_1``
     - 500
     - 3
     - 223 of 223 (100 %)
     - 215,631
     - 86 s
     - pass
   * - ``top_upset_campaign_2``
     - 500
     - 1
     - 225 of 225 (100 %)
     - 213,614
     - 86 s
     - pass
   * - ``top_upset_campaign_3``
     - 500
     - 2
     - 222 of 222 (100 %)
     - 202,512
     - 79 s
     - pass
   * - ``top_upset_campaign_4``
     - 500
     - 3
     - 222 of 222 (100 %)
     - 218,571
     - 86 s
     - pass

Every scratchpad upset was corrected, no upset was silent, no context faulted and every live lane
upset was caught and retried. The nine masked upsets are listed below with what the injector saw.
Upset numbers count from 0 within a run, and the cycle is that of the upset.

.. list-table:: Masked upsets
   :header-rows: 1

   * - run, upset
     - point
     - cycle
     - rule and what the injector saw
   * - 1, 357
     - MAU ``g_lane[6]``, ``qinv_reg[3]`` bit 31
     - 128,489
     - m unchanged: T low 0x2ff8db00 (even), m 0x15372500 with either qinv
   * - 1, 407
     - ``g_unit[1].u_first``, ``u_add_second``, ``q_mid_reg`` bit 5
     - 140,926
     - range check only: q 0x7ffe9001 read as 0x7ffe9021, word 0x3385209
   * - 1, 468
     - ``u_net.lanes_reg`` lane 0, tag bit 3
     - 157,040
     - tag not read: ``op_coef`` low
   * - 2, 431
     - ``g_unit[2].u_second``, ``u_sub_first``, ``q_mid_reg`` bit 21
     - 145,794
     - range check only: q 0x7ffe8801 read as 0x7fde8801, word 0x4f290907
   * - 3, 333
     - ``g_unit[0].u_second``, ``u_sub_second``, ``q_mid_reg`` bit 8
     - 120,435
     - range check only: q 0x7fffd801 read as 0x7fffd901, word 0x1d2b4e98
   * - 3, 426
     - MAU ``g_lane[3]``, ``qinv_reg[3]`` bit 31
     - 145,355
     - m unchanged: T low 0x8b0b2ce6 (even), m 0x1e6a331a with either qinv
   * - 4, 117
     - ``u_net.lanes_reg`` lane 0, tag bit 0
     - 60,774
     - tag not read: ``op_coef`` low
   * - 4, 409
     - ``g_unit[2].u_first``, ``u_sub_second``, ``q_mid_reg`` bit 31
     - 141,922
     - range check only: q 0x7fffd801 read as 0xffffd801, word 0x6ea0c46c
   * - 4, 433
     - MAU ``g_lane[4]``, ``qinv_reg[2]`` bit 31
     - 148,580
     - m unchanged: T low 0xad4b0bca (even), m 0x07c29436 with either qinv

Each q_mid_reg upset left the word below both bounds, so the range check passed the correct word.
Before the masking rules and the full draw over the network lanes, the injector on main classed 11
upsets of the same four seeds as no effect (runs 1 and 4 then retried 222 of 225 and 221 of 225).
They were the same kinds of point: four ``q_mid_reg`` bits, three ``qinv_reg`` bits 31 and four
network tag bits. The MAU and NTT upsets fall on the same lanes and points in both runs. The
permutation upsets differ, because the wider draw changes the network points and with them the
numbering of later upsets.

The classification has two limits. An upset that no check catches is matched to a context fault
only by the contexts that had micro-operations in flight in its unit, so a fault caused by one upset
is also charged to any other undetected upset of the same context. The twiddle multipliers above the
first three eighths are used only in radix-2 and scaling passes, which a stream at N = 1,024 does
not run, so upsets drawn there are mostly idle.

The stream runs no ``AUTO_COEF``, so the tag bits of the lane network are never read in these runs
and every tag upset is masked. No check covers the tags when ``AUTO_COEF`` runs, which the campaign
does not reach.

Test runs
---------

``make test`` runs ``dv/scripts/run_all.sh``. It lists every test directory of ``dv/unit`` and
``dv/top`` with its simulators, runs the list ``JOBS`` at a time through ``dv/scripts/run_test.sh``
and then the model self-check. It prints one line per test and simulator (``pass``, ``FAIL`` or
``KNOWN``, with the run's seconds and, unless it passed, the log) and ends with
``N passed, N failed, N skipped``, the line that ``.ci/run`` reads. A test whose preparation or build
fails is reported as failed. A test named in ``dv/known_failing.txt`` is reported as ``KNOWN`` and
does not fail the run, so a test leaves that list as soon as it passes. Each run log ends with the
seconds spent on the build (or waiting for it) and on the simulation.

A unit test is built from its own ``test.f`` and ``sva.f``. The top-level tests share one build of the
harness for each simulator and pair of sizes, in ``build/test/<sim>/lmf_top_<LANES>x<PAGES>/``. The
first test that needs a build makes it while the others wait on its lock, and a failed build fails
every test that uses it.

The 16-lane top-level tests use two sizes, 256 and 2,048 pages, so ``make test`` makes two
Verilator builds of the harness and one Icarus build. The 256-page build stays because several
checks depend on that size:

- ``top_free_hazard``, ``top_contain_poison_refill`` and the containment tests declare jobs of the
  whole scratchpad, which must wait for every other page to return;
- ``top_quota_wait`` sizes its waiting jobs against 256 free pages;
- ``top_contain_poison_refill`` needs a patrol pass shorter than its slow reads;
- ``top_regs`` and ``top_reset`` also run in Icarus, where each reset zeroes the scratchpad at one
  page a cycle.

The other 256-page tests were left at that size, since the build is made anyway.

The release, throughput and shared-fill containment tests and the mixed stream need 2,048 pages. The
command tests of CKKS, BFV and TFHE and ``top_sequence_fault`` ran at 512 or 1,024 pages only because
their jobs needed more than 256, and they now run at 2,048. Their declared peaks, expected memory
images and checks are unchanged, and a bigger free pool only lets their one job be admitted
sooner. Two of them declared the whole of the smaller scratchpad (``top_cmux_2048`` at 512 pages
and ``top_rescale_4096`` at 1,024). A job that declares every page is still run by
``top_free_hazard`` and the containment tests.

The list is ordered so that the long runs start first:

#. the Icarus top-level test with the highest ``+max_cycles`` (``top_reset``), the longest run;
#. the first Verilator top-level test of each size, which makes the shared build;
#. the other Icarus top-level tests;
#. the unit tests that run in Verilator only, the 256-lane ones among them;
#. the other top-level tests, highest ``+max_cycles`` first;
#. the remaining unit tests, which take seconds to a minute each.

Verilator runs with ``--cc --exe --main --timing --assert -O2 -DLMF_SVA`` and one build job per
test, and the runner then calls make on the generated makefile. The C++ of a unit test is compiled
at ``-O0``. A shared top-level build compiles its fast code (``OPT_FAST``, the evaluation loop) and
the runtime library at ``-O1`` and its slow code (``OPT_SLOW``, constructors and the initial settle,
run once) at ``-O0``. ``CXX_OPT`` overrides all of these. Compiled alone and without its
precompiled header, the slow code of the 256-page harness took 25.8 s of user time at ``-O0`` and
81.8 s at ``-O1``, while ``top_abort`` simulated in 2.6 s of CPU time on that build against 2.5 s and
2.9 s on a build entirely at ``-O1``. We chose the levels from the following runs, each with one
build job on the shared 8-core host while other builds were running. They were made before the slow
code was split off, when ``-O1`` applied to the whole model.

.. list-table::
   :header-rows: 1

   * - run
     - ``-O0``
     - ``-O1``
     - ``-Os``
   * - 16-lane harness, build and ``top_regs``
     - 165 s
     - 435 s
     -
   * - ``top_twiddle_rewrite`` on that build
     - 42 s
     - 7 s
     -
   * - ``top_reset`` on that build
     - 36 s
     - 9 s
     -
   * - ``ctx`` unit test, build and run
     - 50 s
     - 111 s
     - 79 s
   * - ``mmu`` unit test, build and run
     - 44 s
     -
     - 84 s
   * - one 1.5 MB file of the harness model
     - 4.2 s
     - 6.6 s
     - 23.2 s

At ``-O1`` a top-level test runs about five times faster than at ``-O0``, for about 270 s more per
build. With about fifty top-level tests on two shared builds, many of them running 30,000 to
170,000 cycles, ``-O1`` gives the shorter run. Most unit simulations take under a second in
Verilator, so the unit tests stay at ``-O0``. ``make top-target`` builds at ``-O1``, because its
256-lane simulations run for minutes, and splits the model into 16 compiler units.

The Verilator runtime library (``verilated.cpp``, ``verilated_timing.cpp`` and
``verilated_threads.cpp``) takes about 11 CPU seconds at ``-O0``, most of the build of a small unit
test. The first build of each set of flags keeps its objects in ``build/test/verilator/runtime/``
and later builds copy them in before make runs. The copies are touched, because the library
objects depend on the model's makefile. With the copy, the ``skid`` unit test took 3.2 s of user time to
build and run, against 13.4 s for ``fifo``, which compiled the library.

A unit test's model is compiled as one file (make with ``VM_PARALLEL_BUILDS=0``), which also skips
the two precompiled headers. Verilator chooses one compile per generated file for all but the
smallest models, and each of those files reads the whole header set again. We compared the two
with one make job on the shared host. Every build but the ``mau_target`` one per file had the
runtime library already built, and that one compiled it too (about 11 CPU s of its figure).

.. list-table::
   :header-rows: 1

   * - model
     - one compile per file
     - one file
   * - ``mmu_release``
     - 25.9 CPU s
     - 11.9 CPU s
   * - ``mau_target`` (256 lanes, 167 generated files)
     - 165.7 CPU s
     - 96.9 CPU s
   * - ``perm_full`` (256 lanes, 48 generated files)
     - 92.1 CPU s
     - 107.2 CPU s

The permutation model has fewer and larger files, and one file is slower there, but the 34 small
unit models save more than that between them. Each 256-lane file took 1.3 GB of compiler memory.
A shared top-level build keeps one compile per
file, because its slow code is compiled at a lower level than its fast code and the single file
would take the fast level for both.

The Verilator and slang runs of ``lmf_top`` at full size are two separate jobs that start first, and
the rest run beside them. In the two-core run below, the Verilator lint of ``lmf_top`` took 227 s and
its slang run 2 s, the scratchpad, NTT, arithmetic and permutation units 24 to 65 s each and every
other build a few seconds, so the lint step lasts as long as the Verilator lint of ``lmf_top``. Linting the unit file lists at 16 lanes would not shorten the run on two cores, and slang
rejects ``lmf_dma_store`` at 16 lanes (a shift by the whole width of its stage register), so the
units are linted at full size.

``make elab`` reads each file list at 16 lanes and each common module at its own default
parameters, which are the shipped 256 lanes where a module has them. At 16 lanes a scratchpad row is
one store beat and one word-fetch group, so three modules take branches that the shipped size does
not, and ``lmf_top`` is read a second time at 32 lanes:

.. list-table::
   :header-rows: 1

   * - module
     - 16 lanes
     - 32 and 256 lanes
   * - ``lmf_dma_store``
     - ``g_single``
     - ``g_shift``
   * - ``lmf_dma_land``
     - ``g_fifo``
     - ``g_register``
   * - ``lmf_word_fetch``
     - ``g_one``
     - ``g_many``

We listed every generate block that slang instantiates in ``lmf_top`` at 16, 32 and 256 lanes. The
lists at 32 and 256 lanes are equal, and the one at 16 lanes differs only in the rows above. The
units are not read at 32 lanes on their own, because the 32-lane read of the whole block takes every
branch that they hold.

.. list-table::
   :header-rows: 1

   * - build
     - lanes read
   * - ``lmf_top`` (``rtl/lmf.f``)
     - 32 and 16
   * - the unit file lists (``rtl/*/*.f``)
     - 16
   * - the common modules (``rtl/common/lmf_*.v``)
     - their defaults

Elab starts the two reads of ``lmf_top`` and then the permutation unit, the longest builds, and the
others run beside them. Read alone on the shared host, the 32-lane read of ``lmf_top`` took 261 CPU s
(251 s user) and 2.7 GB resident at its peak. A whole ``make elab`` with ``JOBS=2`` on that host,
at a load average of 14 to 24 from other jobs, passed every build in 48 minutes of wall time and
1,614 CPU s, with 4.7 GB resident while the two reads of ``lmf_top`` overlapped. These figures are
inflated by the load and have not been measured on an idle two-core host. The added read is about
as long as the 16-lane one, so it adds about half its CPU time to the step on two cores.

CI time
~~~~~~~

We ran ``.ci/run`` on a clean clone of this tree on two cores, with an empty ``HOME``:

.. code-block:: sh

   git clone <repository> clone && cd clone
   taskset -c 0,1 env JOBS=2 HOME=$(mktemp -d) bash .ci/run

The other six cores of the host were idle for most of the run. ``.ci/run`` prints the wall time and
the CPU time (user and system) of each step.

.. list-table::
   :header-rows: 1

   * - step
     - wall
     - CPU
   * - ``make lint``
     - 189 s
     - 344 s
   * - ``make test``, 157 runs
     - 1,870 s
     - 3,732 s
   * - ``make elab``
     - 160 s
     - 318 s
   * - ``make mutants``
     - 305 s
     - 589 s

The whole run took 2,526 s (42 minutes) and ended with ``160 passed, 0 failed``. An earlier tree
with 147 test runs took 3,189 s (53 minutes) with the other six cores at a load average near 30, so
the load beside the pinned cores counts for much of the difference. Both are inside the 60 minutes
that CI has on two cores, and every test added from here on adds half its CPU time to the run.
The breakdown below is from that earlier run.

A later tree added ``make coverage`` and ``make formal`` to ``.ci/run``, instrumented the Verilator
builds of ``make test`` for coverage, and added the tests of the BFV multiply over several primes,
the dense-key bootstraps, the packing tree, keys at every level, the deeper arithmetic lane and the
fault codes, 173 runs in all. We ran ``.ci/run`` on a clean clone of that tree with an empty
``HOME`` on all eight cores of the host, not pinned, with no other large job beside it:

.. list-table::
   :header-rows: 1

   * - step
     - wall
     - CPU
   * - ``make lint``
     - 156 s
     - 292 s
   * - ``make test``, 173 runs
     - 1,006 s
     - 7,416 s
   * - ``make coverage``
     - 4 s
     - 4 s
   * - ``make elab``
     - 156 s
     - 333 s
   * - ``make formal``
     - 136 s
     - 198 s
   * - ``make mutants``
     - 213 s
     - 720 s

The whole run took 1,672 s and ended with ``179 passed, 0 failed``. Its 8,963 CPU seconds would
take about 75 minutes on two cores, past the 60 that CI has there. We have not run it on two cores.

The next tree added the kill, dispatch, burst and throughput tests, the binding port that takes one
micro-operation per cycle, and the FIFO and skid checkers in every top-level build. ``.ci/run`` on a
clean clone of it, on eight cores beside a netlist simulation and another clone's run, took 62
minutes:

.. list-table::
   :header-rows: 1

   * - step
     - wall
     - CPU
   * - ``make lint``
     - 224 s
     - 460 s
   * - ``make test``, 184 runs
     - 2,134 s
     - 14,741 s
   * - ``make coverage``
     - 7 s
     - 8 s
   * - ``make elab``
     - 523 s
     - 1,285 s
   * - ``make formal``
     - 353 s
     - 376 s
   * - ``make mutants``
     - 476 s
     - 1,596 s

It ended with ``185 passed, 1 failed``. ``make coverage`` failed on seven cover points of the FIFO
checkers at the top that no top-level test fills, which ``dv/coverage/known_misses.tsv`` now lists,
and its report passes on the same data with that list. The 18,466 CPU seconds would take about 150
minutes on two cores. Built without the FIFO and skid checkers, ``top_bfv_mul_limits_1024`` took
151.8 CPU s against 169.9 s with them, on the same host at the same time.

The steps keep both cores busy, so the run lasts about half its CPU time. In ``make test`` that
time went to the following parts, each a single-threaded job on one core, from the build and run
times in the run logs:

.. list-table::
   :header-rows: 1

   * - part
     - jobs
     - seconds
   * - harness builds (16 x 256 and 16 x 2,048 pages)
     - 2
     - 241 and 351
   * - top-level runs in Verilator
     - 72
     - 1,705
   * - top-level runs in Icarus (``top_reset``, ``top_regs``, ``top_first_read``)
     - 3
     - 253, 152 and 73
   * - unit builds in Verilator
     - 38
     - 879
   * - unit runs in Verilator
     - 38
     - 278
   * - unit runs in Icarus
     - 33
     - 382

The four 256-lane unit builds take 546 s of the unit builds (``ntt_target`` 197 s,
``perm_full`` 191 s, ``mau_target`` 136 s and ``ntt_large`` 22 s), and the other 34 about 10 s
each. Of the 16 x 2,048 runs, ``top_bootstrap_1024`` took 208 s and the four upset campaigns
74 to 79 s each. The Icarus top-level tests already run at the smallest size that their cases
allow (16 lanes and the 256 pages that their preparation scripts are written for).

The tests below were added after that run and have not been through ``.ci/run``. Their simulation
CPU times were measured with ``run_all.sh`` on a host shared with other builds, where the
16-lane harness ran at about 4,000 cycles per CPU second. Together they add about 580 CPU seconds,
or about five minutes of the two-core run. The two ``ntt`` rows were measured by running the unit's
own builds on those cases alone.

.. list-table::
   :header-rows: 1

   * - test
     - simulated cycles
     - CPU
   * - ``top_bootstrap_dense_1024``
     - 1,347,547
     - 335 s
   * - ``top_pack_tree_2_1024``
     - 96,699
     - 25 s
   * - ``top_pack_tree_8_1024``
     - 125,245
     - 32 s
   * - ``top_pack_tree_32_1024``
     - 276,606
     - 71 s
   * - ``top_pack_tree_8_2048``
     - 229,171
     - 58 s
   * - ``ntt_large``, the 65,536-point cases
     - about 276,000 of 567,361
     - about 38 s of 78 s
   * - ``cmd``, the tree sequences
     - about 6,800 of 13,321
     - under 1 s
   * - ``ntt``, the translation error cases in Verilator
     - 28,096 of 132,300
     - 7 s
   * - ``ntt``, the translation error case in Icarus
     - 1,151 of 8,371
     - 12 s

Outside ``make test`` the largest single costs are the Yosys ``check`` pass on the flattened
``lmf_top`` and permutation unit (185 s of 263 s and 175 s of 228 s), the PDR proof of
mutant ``m01`` (172 s) and the unmutated Icarus runs that ``make mutants`` makes before judging
its rows (228 s for 13 tests).

An earlier run, on the tree as it stood with 121 test runs and one compile per generated file of a
unit model, took 2,793 s (47 minutes).

Coverage
--------

The Verilator builds of ``make test`` are instrumented for line and branch coverage
(``--coverage-line``) and for the cover properties of the bound checkers (``--coverage-user``).
Each run writes its own ``coverage.dat`` beside its log, so the suite is run once for both the
results and the coverage. ``COVERAGE=0`` builds without it, and ``make top-target`` and the
Verilator reruns of ``make mutants`` do so. The configuration file ``dv/coverage/scope.vlt`` turns
instrumentation off for everything under ``dv/`` and for the macro models, so only the RTL is
measured. Cover properties of the checkers still count, because ``coverage_off`` removes line and
branch points only. Icarus runs are not measured.

``make coverage`` runs ``dv/scripts/coverage.sh``:

#. It takes the data of the last ``make test`` in ``build/test``. When that run is missing, was a
   run of chosen tests, or is older than any file under ``rtl/`` or ``dv/``, it runs the suite
   first.
#. Every Verilator run that passed must have left its ``coverage.dat``, otherwise the target fails.
#. ``verilator_coverage`` merges the files into ``build/coverage/merged.dat`` and annotates every
   source under ``build/coverage/annotated``, where an uncovered point is marked ``%000000``.
#. ``dv/scripts/coverage_report.py`` reads the merged file and ``dv/coverage/exclusions.tsv``, and
   prints the figures per unit, the files with the most uncovered lines (all of them in
   ``build/coverage/uncovered.txt``) and every cover point that was never hit (all counts in
   ``build/coverage/cover_points.txt``). It fails on a missing or unreadable file.

The target fails when lines or branches of the whole RTL are below 90 %, when a cover point was
never hit and is not listed in ``dv/coverage/known_misses.tsv``, or when an exclusion no longer
matches its file. A listed point is reported as ``KNOWN`` without failing the target, in the way a
test in ``dv/known_failing.txt`` is reported without failing ``make test``, and a listed point that
a test has come to hit is named so that its row can go.

A source line counts once. It is covered when a line or branch point whose statements include it
was hit in any instance and any run, so a line of a per-lane module is covered when one lane of
one test ran it. A branch is one of Verilator's branch points, the ``if`` and ``else`` arm of an
``if`` or the two arms of a ``?:``, merged over instances by file, line and column. Case items and
``else if`` arms are line points in Verilator and count as lines. A unit is a directory
``rtl/<unit>/``, with ``rtl/common/`` as one more.

Exclusions
~~~~~~~~~~

Each row of ``dv/coverage/exclusions.tsv`` names a path pattern, the text of the line it excludes
(``*`` for the whole file) and the reason. A row whose text is no longer found fails the target, so
an exclusion cannot outlive its line.

.. list-table::
   :header-rows: 1

   * - excluded
     - reason
   * - ``rtl/common/macros/*.v``
     - simulation models of the ASAP7 fakeram and fakeregfile macros, which layout replaces; they
       are also left uninstrumented, because every scratchpad access runs through them
   * - the constant functions of ``lmf_ram_sp``, ``lmf_ram_1r1w`` (macro tiling), ``lmf_ntt_plan``
       (pass plan ROM), ``lmf_cmd_check`` (table lengths), ``lmf_spm_top`` (port numbers),
       ``lmf_perm_net``, ``lmf_perm_rot`` and both SECDED modules (check matrix)
     - called only in ``localparam`` expressions, so they run at elaboration and never in
       simulation
   * - the ``default`` arms of the state registers of ``lmf_ntt_seq``, ``lmf_mmu_sweep`` and
       ``lmf_perm_gen``
     - the encodings they catch are not states, and only an upset of the register reaches them
   * - two ``default`` arms of ``lmf_sb_decode``
     - the permutation and DMA cases list every opcode of their unit, and the expander faults any
       other opcode before dispatch

A row whose text is a function header excludes the whole function.

Cover points
~~~~~~~~~~~~

A cover point is a ``cover property`` in a checker under ``dv/sva/``. Verilator counts the cycles in
which its expression held. A point inside a named block of its checker is reported by that block
and label, so a point of ``lmf_unit_cover_chk`` has the same name in a unit test and at the top.
Any other point is named by the two instances above its checker, counted from the design under test
(``dut`` or ``u_dut``), so a FIFO inside a unit has one name in every test of that unit.

.. list-table::
   :header-rows: 1

   * - checker, bound to
     - points
   * - ``lmf_unit_cover_chk``, each execution unit, in its unit test and at the top
     - every micro-operation issued to its unit (25), a reissue on each unit, every completion
       status other than ``ST_CLEAN`` that the unit can report (20) and an issue held by the unit
   * - ``lmf_top_cover_chk``, ``lmf_top`` in every top-level test
     - ``NOP``, ``FENCE``, ``FREE`` and ``JOB_END`` at dispatch; every fault code reported by the
       context manager, the expander, the scoreboard and the memory manager, and both binding
       errors; a kill with each of the 15 fault codes; a reissue that completes clean and one that
       fails again; a dispatch held, a context out of window credit, a job waiting for admission and
       32 key bursts open; the corner cases below
   * - ``lmf_fifo_chk``, ``lmf_skid_chk``, every ``lmf_fifo`` and ``lmf_skid``, in the unit tests
       and the top-level tests
     - full, and empty again after being full
   * - the unit checkers (``lmf_key_top_chk``, ``lmf_dma_top_chk`` and others)
     - their own points, such as every key ID in use or a kill with data bursts open

The corner cases of the requirements each have a point of ``lmf_top_cover_chk``. The checker
follows the window slot of every issued micro-operation (reissue, in place, ``KEY_LOAD`` and its
context), the contexts bound to each twiddle slot from the answer to their request to its release,
and the degree and prime 0 of each context's last job that reached ``JOB_END``.

.. list-table::
   :header-rows: 1

   * - corner case
     - point
     - expression
     - cycles hit
   * - a residue failure on an in-place operation
     - ``c_residue_in_place``
     - ``ST_RESIDUE`` for an operation whose destination is one of the sources it reads
     - 390
   * - a context aborted while its key bursts are in flight
     - ``c_kill_with_key_bursts``
     - a kill starts while a ``KEY_LOAD`` of that context is issued and not complete and a key
       burst is open
     - 3
   * - an uncorrectable error in a twiddle buffer shared by two contexts
     - ``c_twiddle_uncorr_shared``
     - ``tw_rd_uncorr`` on a beat of a slot bound to two contexts or more
     - 3
   * - degree and primes changing between back-to-back jobs
     - ``c_job_degree_changes``, ``c_job_primes_change``
     - the first operation on prime 0 of a job has another degree, or another prime 0, than the
       previous job of its context
     - 5 and 5
   * - a page quota exhausted while jobs wait
     - ``c_quota_spent_with_waiter``, ``c_admission_short_of_pages``
     - a writer's reservation does not fit while the admission head waits, and the admission head
       waits with fewer free pages than its peak
     - 6,973 and 5,055

A reissue that completes clean was hit 902 times and one that fails again 3 times, and every kill
cause but ``LMF_FAULT_CTRL_ECC`` was hit at least once. Sixteen points were hit by
``top_fault_codes`` alone: ``NOP`` and ``FENCE`` at dispatch, the expander's ``OPCODE`` and ``HANDLE``
faults, the context manager's ``PARAM`` and ``RING_BUS`` faults, both binding errors with their
scoreboard faults, the scoreboard's ``QUOTA`` fault and the kills with ``OPCODE``, ``HANDLE``,
``QUOTA``, ``RING_BUS`` and ``UNMAPPED``. ``top_quota_tight`` was written for the quota corner case,
whose points other tests had hit already.

Results
~~~~~~~

We ran ``JOBS=3 make test`` and then ``JOBS=3 make coverage`` on a copy of this tree (``git
archive``) on the shared host. All 159 runs passed, and ``make coverage`` merged the data of 122
Verilator runs in 3 s and reported the figures below.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - %
     - branches
     - %
   * - ``cmd``
     - 534 of 535
     - 99.8
     - 142 of 142
     - 100.0
   * - ``common``
     - 306 of 306
     - 100.0
     - 108 of 108
     - 100.0
   * - ``ctx``
     - 635 of 644
     - 98.6
     - 239 of 244
     - 98.0
   * - ``dma``
     - 508 of 508
     - 100.0
     - 261 of 262
     - 99.6
   * - ``host``
     - 91 of 91
     - 100.0
     - 28 of 28
     - 100.0
   * - ``key``
     - 189 of 189
     - 100.0
     - 86 of 86
     - 100.0
   * - ``mau``
     - 452 of 452
     - 100.0
     - 193 of 196
     - 98.5
   * - ``mmu``
     - 1,016 of 1,017
     - 99.9
     - 295 of 302
     - 97.7
   * - ``ntt``
     - 728 of 732
     - 99.5
     - 385 of 388
     - 99.2
   * - ``perm``
     - 451 of 451
     - 100.0
     - 230 of 230
     - 100.0
   * - ``rel``
     - 244 of 244
     - 100.0
     - 64 of 64
     - 100.0
   * - ``sb``
     - 402 of 402
     - 100.0
     - 97 of 100
     - 97.0
   * - ``scale``
     - 250 of 250
     - 100.0
     - 63 of 64
     - 98.4
   * - ``spm``
     - 133 of 133
     - 100.0
     - 54 of 56
     - 96.4
   * - whole RTL
     - 5,939 of 5,954
     - 99.7
     - 2,245 of 2,270
     - 98.9

Without the exclusions other than the macro models, the whole RTL stood at 5,940 of 6,191 lines
(95.9 %) and 2,245 of 2,306 branches (97.4 %), so the constant functions were nearly all of the
difference. The lines still uncovered are nine in the context state machine
(``lmf_ctx_state``), three in the NTT control, and one each in the expander (the residue of the
gadget word as a scalar), the memory manager's free pool and the NTT sequencer (a poisoned
twiddle beat). ``build/coverage/uncovered.txt`` lists them.

Of the 240 cover points, 193 were hit. In that run the FIFO and skid checkers were bound in the
unit tests only. The 47 points never hit are:

- ``c_cmd_fault_ctrl_ecc``, ``c_mmu_fault_ctrl_ecc`` and ``c_kill_ctrl_ecc`` of
  ``lmf_top_cover_chk``: no top-level test makes a double error in a control RAM (the ``mmu`` and
  ``cmd`` unit tests do);
- ``c_reissue`` of the DMA and the streamer: no test reissues a ``LOAD``, ``STORE`` or
  ``KEY_LOAD``, because the top-level harness forces residue failures on the MAU and the NTT unit
  only and the unit testbenches of the DMA and streamer do not reissue;
- ``c_err`` of the radix-2 butterfly of the NTT unit and of its adders, subtractors and multiplier
  (9 points): the residue tests of the NTT unit fail radix-4 passes only;
- ``c_two_completions`` of ``lmf_dma_ops_chk`` in the DMA and streamer, and ``c_request_waits`` of
  ``lmf_key_top_chk``;
- 30 points of 16 queues: 14 FIFOs and the reservation skid buffer never fill (among them the
  queues of the memory manager's control pipeline, the ring events, the DMA orders and the
  scrubber), and the free page FIFOs and the version FIFO of the memory manager fill but never
  drain, because no test allocates every page or version.

Each of these points has a row in ``dv/coverage/known_misses.tsv`` with its reason, and the
README lists them as a known issue. The target passes on both figures and reports the listed
points as ``KNOWN``.

Cost
~~~~

The instrumentation makes every Verilator build and run slower, and ``make test`` pays for it once
for both purposes. We measured it on the same tree with one build directory per setting, all three
run side by side on the shared host (load average near 20), with ``/usr/bin/time`` for the CPU time
of each ``run_test.sh`` call and Verilator's own report for the simulation alone:

.. list-table:: CPU seconds
   :header-rows: 1

   * - run
     - not instrumented
     - instrumented, macro models too
     - instrumented, as committed
   * - 16 x 256 harness build and ``top_abort``
     - 206.3
     - 292.9
     - 267.8
   * - ``top_abort``, simulation
     - 1.49
     - 2.61
     - 2.43
   * - ``top_quota_wait``, simulation
     - 2.91
     - 4.76
     - 4.58
   * - ``top_free_hazard``, simulation
     - 2.14
     - 3.56
     - 3.30
   * - ``top_contain_uncorr``, simulation
     - 1.66
     - 2.78
     - 2.71
   * - ``mmu`` unit test, build and run
     - 17.9
     - 26.7
     - 21.8
   * - ``mmu``, simulation
     - 1.99
     - 2.74
     - 2.15

Leaving the macro models uninstrumented took about 9 % off the instrumented harness build and
3 % to 8 % off the top-level simulations. A top-level simulation still takes about 60 % more CPU
time, a harness build about 30 % more, and Icarus runs nothing more.

The suite run under Results took 4,399 CPU s and 1,641 s of wall time for ``make test``, with the load average of
the host between 5 and 10, against 3,732 CPU s for the uninstrumented suite of 157 runs in the
two-core CI run above, 18 % more with two more tests. An earlier instrumented run of the suite on
a host at a load average near 20 took 4,749 CPU s, so the CPU time depends on the load beside it.
At half its CPU time on two cores, ``make test`` would take about 37 to 40 minutes and ``.ci/run``
with ``make coverage`` about 48 to 53 of its 60. We have not run ``.ci/run`` on two cores with
coverage.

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
     - the last result, ``equivalent:`` for a survivor proved equivalent, or ``waived:`` followed by
       the reason a survivor is accepted

Drawing
~~~~~~~

``dv/scripts/mutants_draw.sh COUNT [CLASS]`` appends COUNT rows and never rewrites a row. Candidate lines are
taken from every ``rtl/<unit>/*.v`` file, including ``rtl/common/`` but not its macro models. Blank
lines, comments, declarations, ``begin``/``end`` scaffolding, loop headers, reset branches and code
under ``ifdef`` are left out, as is every line that no operator can change. A line
is counted as control logic when it names state, a handshake, a counter or pointer, a credit, an
arbiter grant, a kill or an error, and as datapath otherwise. Half of the rows are drawn from each
class with ``shuf`` on a random stream keyed by ``MUTANT_SEED`` (default ``lomami-fhe``), the class
and the first new row number, so the same table always gives the same draw. A line already in the
table, by its number or by its old text, is not drawn again. A removed row is replaced by a draw of
its own class (``mutants_draw.sh 1 datapath``), which keeps the two halves even.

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

``make mutants`` runs ``dv/scripts/mutants_run.sh`` on every row, ``JOBS`` at a time, and ``.ci/run``
runs it after ``elab``. Ids given on the command line restrict the run. Rows with an ``equivalent:``
note start first, because their proof runs after the test, and the other rows follow in the order of
their test's unmutated run time, the slowest first.

A row is found in its file by its old text, because other work moves lines while the table stays
fixed. Text in comments is ignored, and of several matches the one nearest the recorded line is
taken. ``dv/scripts/mutants_apply.sh`` writes the changed file into a copy of ``rtl/`` and ``dv/``
under ``build/mutants/<id>/``. Only a row whose old text is no longer in its file is reported as
gone.

The tests run in Icarus, whose compile step takes seconds. In our runs a Verilator build of the
NTT test took 12.5 minutes, while the whole Icarus run of that test at 16 lanes took about two
minutes on a lightly loaded host.

- Every test named by a row first runs on an unmutated copy under ``build/mutants/base/``. A mutant
  is judged only against a test that passes there, otherwise a failure would count as a kill. The
  test's ``prep.py`` runs once, and its mutants read the same cases.
- The module ``mutant_watchdog`` (``dv/bfm/mutant_watchdog.sv``) is compiled as a second top module.
  It reports the simulation time at which the unmutated run ended, and ends a mutant's run with a
  ``FAIL`` message at twice that time plus 1,000 cycles. A hung mutant is therefore failed by its
  test. The testbenches' own cycle watchdogs are set far above a normal run and would take many
  minutes to expire in Icarus.
- A run is stopped at its first failure message (``FAIL``, ``ERROR``, ``FATAL``, a Verilator
  ``%Error`` or a failed assertion).
- A mutant that survives in Icarus and has no ``equivalent:`` or ``waived:`` note is run again with
  ``dv/scripts/run_test.sh`` in Verilator when its test has an ``sva.f``, because the bound checkers
  run only there.
- ``MUTANT_TIMEOUT`` (default 900 s) is a wall-clock limit that only guards against a stuck
  simulator. Reaching it is not a kill.

Each row prints one line that begins with ``pass`` or ``FAIL``, as the other CI targets do. The run
ends with a tally of the results below and fails when a row line is ``FAIL``, when more than two rows
of the table are waived, or when a selected row reports nothing.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
     - Line
   * - killed
     - a check, an assertion or the watchdog failed the test
     - pass
   * - equivalent
     - the test passes, and the row's proof in ``dv/formal/mutants/`` holds
     - pass
   * - waived
     - the test passes, and the note gives the reason after ``waived:``
     - pass
   * - survived
     - the test passes in Icarus, and in Verilator where the test has bound checkers
     - FAIL
   * - not-judged
     - the test fails unmutated, the simulator crashed or the wall-clock limit was reached
     - FAIL
   * - no-build
     - the mutant does not compile, and the row leaves the table
     - FAIL
   * - gone
     - the old text is no longer in the file, and the row leaves the table
     - FAIL

A replacement for a removed row comes from a later draw. A unit's rows join CI in the landing where
its own tests first pass.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A survivor that no test can kill is proved equivalent, and its note starts with ``equivalent:``.
``make mutants-proof`` runs ``dv/formal/mutants/prove.sh``, which places the RTL as it is under
``gold/`` and the mutated copy under ``gate/`` and runs the row's proof, ``<id>.eqy`` or
``<id>.sby``. The runner calls the same script for each such row, so a proof that stops holding fails
``make mutants`` too.

- m10 and m11 are proved with eqy. Registers match by name in both copies, so every partition is
  combinational and depth 1 suffices. The SAT strategy is tried first with a 20 s limit, and a
  partition it does not finish goes to SymbiYosys with bitwuzla. For m10 the nets ``start_slot`` and
  ``start_valid`` are excluded from matching. The mutant changes ``start_slot`` only while
  ``start_valid`` is low, and a partition that took both as free inputs would lose that relation.
- m01 changes a reset value, so ``issued_reg`` never matches between the copies, and eqy cannot
  relate them. It is proved with a SymbiYosys miter built by ``miter -equiv``, as mcy builds its
  equivalence checks, and the ``abc pdr`` engine, which finds the inductive invariant itself. Both copies start
  from one all-zero state, and reset is a free input from then on. The slot RAMs are removed with
  ``expose -evert``, so their inputs are compared as outputs and their read data is one free input
  shared by both copies, which covers any RAM content.
- The m01 miter compares ``fill_slot``, ``fill_addr``, ``fill_beats`` and ``fill_offset`` only while
  ``fill_valid`` is asserted (``key_twid_view.sv``), because ``lmf_key_top`` reads them only in a
  ``fill_fire`` cycle. The mutant does change ``fill_offset`` while no fill is requested. A first run
  that compared it unmasked failed at step 1 on that output.

Results
~~~~~~~

The table holds 30 rows, 15 control and 15 datapath. Row m21 (``lmf_ram_sp``) was removed because it
did not build, and m24 (``lmf_bfly_r2``) because its line went away with the fault-injection XOR of
the butterfly. m12 and m15 were removed because their text left ``lmf_ntt_seq`` when the translation
prefetch moved into ``lmf_ntt_pages``. m31, m32, m33 and m34 were drawn with ``mutants_draw.sh`` to
replace them, one class at a time, and each was committed before it ran. The results below are from
``make mutants`` with ``JOBS=6`` on a clean clone of the final tree, which took 378 s.

.. list-table::
   :header-rows: 1

   * - Test
     - Rows
     - Killed
     - Equivalent
     - Waived
   * - mmu
     - 6
     - 5
     - 1 (m11)
     - 0
   * - ctx
     - 5
     - 4
     - 0
     - 1 (m32)
   * - perm
     - 4
     - 4
     - 0
     - 0
   * - dma
     - 3
     - 3
     - 0
     - 0
   * - ntt
     - 2
     - 1
     - 1 (m10)
     - 0
   * - key
     - 2
     - 1
     - 1 (m01)
     - 0
   * - modadd
     - 2
     - 2
     - 0
     - 0
   * - sb, fifo, host, spm, modmul, secded
     - 1 each
     - 6
     - 0
     - 0
   * - Total
     - 30
     - 26
     - 3
     - 1

No row survives. Notes on the results:

- Three kills come from the mutant watchdog, because the test hung (m06, m09 and m30).
- The five rows that the bound checkers had killed in Verilator (m02, m03, m06, m07, m25) are also
  killed in Icarus, by the testbench checks, the memory model's protocol check or the watchdog.
- m20 (an out-of-range write port index in ``lmf_spm_top``) cannot be elaborated by Icarus and is
  killed in Verilator, where the read data check of port 4 fails at cycle 90.
- m05 is killed by a case in the ctx test. After a reset, context 2 runs a job on rings left at their
  reset size, so no ``RING_SIZE`` write clears the consumed index, and its completion record reports
  index 7 instead of 8.
- m19 (``flt_ctx`` inverted in ``lmf_mmu_top``) is killed by the mmu test, which now forces a double
  error on a bind and checks the context that the fault report names.
- m32 (the reset value of ``rsrc_offset_reg`` in ``lmf_ctx_job`` inverted) survives in Icarus and
  Verilator and is waived. The register is read only while ``rsrc_valid_reg`` is set, and the pick
  that sets it loads the register in the same cycle, so the reset value never reaches the ring unit.
  No equivalence proof has been run for it.
- The m01 and m10 proofs read ``lmf_res127``, which the streamer and the NTT control now use. With it,
  m01 took 228 s and m10 29 s under ``make mutants-proof`` at ``JOBS=4``.

Formal proofs
-------------

``make formal`` runs ``dv/formal/run.sh``, which proves every ``dv/formal/*.sby`` with SymbiYosys and
prints one line per proof with its engine, its reach and its time. A proof passes only when
SymbiYosys reports PASS. A failure, an undecided induction and a timeout (900 s in every file) all
fail the target.

Each harness instantiates one unit at the size in the table, drives every input freely apart from
the assumptions listed below, and keeps a shadow of what the unit has been asked to do. Yosys takes
immediate assertions only, so the harness states its properties as ``assert`` inside ``always @*``,
and the implications are written out as concurrent SVA in the bound checkers, which the unit tests
run in Verilator. Where induction needs it, the harness also asserts invariants that tie its shadow
to the unit's registers. They are proved along with the properties, so they add no assumption.

- The scoreboard's window is 32 entries and 16 contexts, set in ``lmf_defs.vh`` rather than by a
  parameter, so ``lmf_sb_order`` is proved at full size. The harness picks a producer slot and a
  consumer slot as free constants, which covers every pair.
- ``lmf_mmu_ctl`` is proved with the outputs of its two queues (``relq_count``, ``decq_count``,
  ``decq_valid``) cut to free values by ``cutpoint``, so the result holds for any behaviour of the
  release engine and of the pipeline behind stage 0.
- The burst ID table is shared by the DMA and the streamer. Its harness plays the AXI slave, which
  returns only the beats and responses that are owed on an ID.
- ``lmf_mmu_sweep`` is proved with one handle of one context, picked as free constants and held for
  the run, which covers every handle. The harness assumes that a closing context takes no
  destination bind step from the start of its sweep until its close ends, which the bind stepper
  gives and ``a_no_mark_in_sweep`` checks in simulation.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Size
     - Engine
     - Depth
     - Result
     - Wall time
   * - A held request is granted within N - 1 uses of the grant by others. A grant is one-hot, goes
       to a requester, and is given whenever there is a request.
     - ``lmf_rr_arb``
     - N = 4
     - abc pdr
     - unbounded
     - proved
     - below 1 s
   * - An ID is handed out only when nothing is owed on it. It stays busy exactly while read beats or
       write responses are owed, and it is freed by the last of them. A busy burst of an operation
       is dead exactly when its operation has been seen killed since its allocation, the dead flag
       given with a beat or response is that burst's, ``ctx_bursts`` shows exactly the contexts
       with a busy burst of an operation, and the error flag of a read burst covers exactly the
       beats of that burst.
     - ``lmf_dma_ids`` (DMA and streamer)
     - 8 IDs
     - smtbmc yices, k-induction
     - unbounded (depth 2)
     - proved
     - 33 s
   * - ``kill_valid`` is low two cycles after the first cycle in which every ``kill_ack`` is high, and
       ``kill_done`` is asserted exactly in the first cycle it is low.
     - ``lmf_rel_kill``
     - 16 contexts, 5 event inputs, 10 units
     - abc pdr
     - unbounded
     - proved
     - 3 s
   * - Kills start only for waiting contexts and in the order their faults arrived, ties in context
       order, so a faulted context waits behind at most 15 other kills. The harness picks the two
       contexts as free constants. ``fault_wait`` is high exactly from the cycle after a context is
       queued until its ``kill_done``, and always for the context under kill.
     - ``lmf_rel_kill``
     - 16 contexts, 5 event inputs, 10 units
     - smtbmc yices, k-induction
     - unbounded (depth 1)
     - proved
     - 266 s
   * - An operation completes once, when it is marked issued and none of its chunks is open, or,
       once killed, when every open chunk holds a burst on the bus and the planner has ended it or
       never taken it. Its entry is freed only after it has completed and the planner has ended it,
       with every chunk finished or, once killed, with only chunks on the bus left. A kill is
       acknowledged only when every operation of the context has completed, such an operation
       completes as aborted, and ``ctx_bursts`` is high for every context with an operation not
       completed.
     - ``lmf_dma_ops`` (DMA and streamer)
     - 4 operations, 4 done sources and 2 bus end sources as in the DMA, 2 and 1 as in the streamer
       (``dma_drain``, ``key_drain``)
     - smtbmc yices, k-induction
     - unbounded (depth 2)
     - proved
     - 4 s and 3 s
   * - A waiting sweep step is passed by at most four retire steps (one in a kill), and is taken in
       the first cycle after them in which the release lane has room for a retire step.
     - ``lmf_mmu_ctl``, queue outputs cut
     - 64 versions
     - abc pdr
     - unbounded
     - proved
     - 6 s
   * - A sweep steps each handle at most once, and a kill sweep starts after at most the one sweep
       that was running at the kill. ``kill_ack``, and ``jrel_done``, are never asserted while a
       handle that a destination bind other than a FREE wrote since its last sweep step is left. ``kill_ack`` follows
       in the cycle after the one in which the sweep has ended and the context is clean.
     - ``lmf_mmu_sweep``
     - 16 contexts, 256 handles
     - smtbmc yices, k-induction
     - unbounded (depth 2)
     - proved
     -31 s
   * - An allocation returns distinct pages that no one owns. With no allocation or release under
       way, the free count and the owned pages add up to every page.
     - ``lmf_mmu_pool``
     - 16 pages
     - abc bmc3
     - bounded, 10 cycles
     - no failure
     - 67 s
   * - A consumer dispatched behind a valid entry of its context that writes one of its handles, or
       behind a fence, is not cleared to issue until that entry leaves the window.
     - ``lmf_sb_order``
     - 32 slots, 16 contexts
     - smtbmc yices, k-induction
     - unbounded (depth 1)
     - proved
     - 13 s
   * - After a first residue or twiddle failure the entry keeps its slot and is not done, so it is
       not retired and keeps its sources, and it is offered for reissue until its second completion.
       It runs at most twice and commits only a clean completion.
     - ``lmf_sb_slot``
     - one entry
     - smtbmc yices, k-induction
     - unbounded (depth 2)
     - proved
     - 1 s

The times are from ``taskset -c 0,1 make formal JOBS=2`` on a clean clone of the branch, which took
237 s in all while other jobs shared the machine, except those of the kill order and the operation
table, which come from ``dv/formal/run.sh`` with two jobs after the kill no longer waited for
bursts. The kill order proof sets the total, and the other
nine finish beside it on the second core. A second run with ``key_drain`` added, on a busier machine,
took 339 s, with 338 s for the kill order proof and 159 s for the pool proof. An earlier run of the eight proofs without it and without
the operation table took 62 s. The bounded pool proof is the longest of those. A cover run of the same harness, outside the
target, first reached the allocation of a page that had been released before at cycle 9, so 10
cycles take in the free list fill, one allocation, its release and a second allocation. Induction
was not attempted for the pool, because it needs invariants over the contents of the eight free
FIFOs and of the release queue.

The same rules run as concurrent SVA in the bound checkers:

.. list-table::
   :header-rows: 1

   * - Checker
     - Assertions
     - Tests
   * - ``lmf_rr_arb_chk``
     - ``a_grant_onehot``, ``a_grant_requested``, ``a_grant_when_requested``, ``a_served_within_n``
     - ``rr_arb``, every test of a unit with an arbiter
   * - ``lmf_dma_ids_chk``
     - ``a_alloc_free``, ``a_r_busy``, ``a_b_busy``, ``a_r_last_frees``, ``a_b_last_frees``,
       ``a_busy_by_alloc``, ``a_freed_by_end``, ``a_dead_marked``, ``a_dead_sticky``
     - ``dma``, ``dma_rate``, ``key``
   * - ``lmf_dma_ops_chk``
     - ``a_kill_ack``, ``a_finish_drained``, ``a_killed_aborted``, ``a_bus_within``,
       ``a_release_drained``
     - ``dma``, ``dma_rate``, ``key``
   * - ``lmf_rel_kill_chk``
     - ``a_done_after_ack``, ``a_done_only_after_ack``, ``a_start_oldest``, ``a_kill_within_fifteen``
     - ``rel``
   * - ``lmf_mmu_ctl_chk``
     - ``a_sweep_passed``, ``a_sweep_goes``
     - ``mmu``, ``mmu_release``, ``mmu_kill_*``, ``mmu_cex_*``, ``mmu_lanes``, ``mmu_failed_bind``
   * - ``lmf_mmu_sweep_chk``
     - ``a_one_step_per_handle``, ``a_one_sweep_ahead``, ``a_ack_after_sweep``, ``a_ack_when_clean``,
       ``a_no_mark_in_sweep``
     - the same
   * - ``lmf_mmu_pool_chk``
     - ``a_alloc_fresh``, ``a_release_owned``, ``a_pages_conserved``
     - the same
   * - ``lmf_sb_order_chk``
     - ``a_wait_for_producers``
     - ``sb``, ``sb_directed``
   * - ``lmf_sb_slot_chk``
     - ``a_first_failure_retries``, ``a_retry_not_retired``, ``a_retry_issuable``, ``a_two_runs``
     - ``sb``, ``sb_directed``

The top-level tests bind only ``lmf_top_chk``, so these checkers run in the unit tests alone. We ran
``top_contain_release``, ``top_contain_release_busy``, ``top_ext_product_1024``, ``top_abort_key``
and ``top_mixed_stream`` on the RTL with the sweep hold, and all passed.

The sweep hold proof found the unbounded wait that the hold removes. On the tree before it, the proof
fails at cycle 261, just after the 256-cycle clear of the handle table: with more than two versions
queued for release, bind and retire steps of other contexts pass a waiting sweep step for as long as
they come. The kill sweep bound in the unit boundaries note comes from this proof and the sweep proof.

These were not proved:

- That a killed context's bursts do drain. The operation table is proved to keep them in
  ``ctx_bursts`` until they have, but their return depends on the AXI slave, and the drain is
  covered by ``top_abort_key``, the ``top_contain_*`` tests and the held reads of the ``dma`` and
  ``key`` unit tests. That the context manager holds the record on ``ctx_bursts`` is checked in the
  ``ctx`` unit test only.
- A cycle bound from a kill to every unit's acknowledge. Only the memory manager's sweep and the
  reliability unit's handshake are proved, and both bounds are in steps and acknowledges, not in
  cycles, because the release engine and the units' aborts set the rest.
- The scratchpad bank arbiters and the other arbiters built into the units. Only ``lmf_rr_arb`` is
  proved.
- Page ownership through binds, frees and kills in ``lmf_mmu_top``. Only the pool is proved, and the
  handle and version tables rest on the Murphi models and the unit tests.
- The scoreboard around its window. The order and slot proofs take the wiring of ``lmf_sb_top`` as
  given (``issuable`` needs ``dep_clear``, and a retire needs ``done``), and the write-after-read rule
  is checked only in simulation.
