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
     - RLWE encryption and RGSW key rows for the external product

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
- the external product of an RLWE encryption with an RGSW key decrypts to the expected message.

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

Every 16-lane test passes in Verilator against the integrated ``lmf_top``. A build takes five to ten
minutes, and a test then runs 8,000 to 22,000 cycles in under ten seconds.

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
   * - ``top_target_ntt``, ``top_target_mul``
     - 
     - not yet run to completion, see below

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
- every procedure command other than ``EXT_PRODUCT``, whose microcode has not been written;
- ``BCONV``, ``RDIV``, ``QREM``, ``SADD`` and ``SMUL`` at the top level.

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
under ``ifdef`` (fault injection) are left out, as is every line that no operator can change. A line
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
runs it after ``elab``. Ids given on the command line restrict the run.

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

The table holds 30 rows, 15 control and 15 datapath. Row m21 (``lmf_ram_sp``) had been removed
because it did not build, and m31 (``lmf_ctx_queue``, datapath) was drawn with
``mutants_draw.sh 1 datapath`` to replace it. The table was committed before m31 ran. We then ran
``make mutants`` with ``JOBS=2`` on this branch and ``make mutants-proof`` on its own.

.. list-table::
   :header-rows: 1

   * - Test
     - Rows
     - Killed
     - Equivalent
     - Survived
   * - mmu
     - 6
     - 4
     - 1 (m11)
     - 1 (m19)
   * - perm
     - 4
     - 4
     - 0
     - 0
   * - ctx
     - 4
     - 4
     - 0
     - 0
   * - ntt
     - 3
     - 2
     - 1 (m10)
     - 0
   * - key
     - 2
     - 1
     - 1 (m01)
     - 0
   * - dma, modadd
     - 2 each
     - 4
     - 0
     - 0
   * - sb, fifo, host, spm, bfly, modmul, secded
     - 1 each
     - 7
     - 0
     - 0
   * - Total
     - 30
     - 26
     - 3
     - 1

No row is waived. The rows that had never run (m04 and m09 in ``lmf_perm_gen``, m10, m12 and m15 in
the NTT unit) were found by their text, m04 and m09 one line above the recorded line. Notes on the
results:

- Five kills come from the mutant watchdog, because the test hung (m06, m09, m12, m15, m30).
- The five rows that the bound checkers had killed in Verilator (m02, m03, m06, m07, m25) are also
  killed in Icarus, by the testbench checks, the memory model's protocol check or the watchdog.
- m20 (an out-of-range write port index in ``lmf_spm_top``) cannot be elaborated by Icarus and is
  killed in Verilator, where the read data check of port 4 fails at cycle 90.
- m05 is killed by a new case in the ctx test. After a reset, context 2 runs a job on rings left at
  their reset size, so no ``RING_SIZE`` write clears the consumed index, and its completion record
  reports index 7 instead of 8.
- m19 (``flt_ctx`` inverted in ``lmf_mmu_top``) survives, because the mmu test does not check the
  fault context output yet. ``make mutants`` fails on this row until it does.

The run took 29.5 minutes and 26 minutes of CPU time, on a host shared with other builds at a load of
14 to 20 on 8 cores. The unmutated runs took the first 11 minutes. Within the rows, each of the three
proofs took 3 to 4 minutes, and the Verilator runs of m19 and m20, each after a build of its
unmutated test, took about 6 minutes at the end. That is well above the few minutes we aim at for a
CI target. ``make mutants-proof`` with ``JOBS=2`` took 5 minutes at a load of 16 to 19: m01 81 s,
m10 68 s and m11 105 s.
