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

- the job's limbs are loaded after a first doorbell, and the bench waits until the data memory has
  been quiet for 200 cycles, so the limbs are resident;
- a second doorbell rings for the operations and JOB_END;
- memory latencies are fixed (data 200 cycles, key 400 cycles), so descriptor fetch, expansion,
  JOB_END and the record write cancel out.

Each measured job guards the input limbs, and a read burst of them between the second doorbell and the
record fails the test. A measurement that is missing, zero or negative also fails it. The checked job
(load, operation, store, compare with the model) runs before the measured jobs. After the first
doorbell after reset the data memory stays quiet for far longer than 200 cycles before the limb load
starts, and when a measured job came first, its load fell into the measured interval.

The cold NTT figure is the job with one transform less the job with none, with ``TW_INVAL`` written
first. The prefetched figure is the job with two dependent in-place transforms less the job with one,
so the second transform finds its table in a slot. The product figure is the job with one ``MUL``
less the job with none. Each figure still contains one expansion (at least 8 cycles) that the targets
do not count, so the measurement is conservative. The figures are printed as ``figure`` lines.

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
   * - ``mul_65536``
     - 296 cycles
     - 284

The product misses its target by 12 cycles. The figure contains the expansion and issue of the
``MUL`` descriptor, which the unit-level figure of ``dv/unit/mau_target`` (from issue to completion)
does not. A 16-lane copy of the test at 4,096 points, which also has 256 rows, gave the same 296
cycles.

Tests
-----

Top-level tests run at 16 lanes, apart from the two target tests at 256 lanes. A top-level test is a
directory ``dv/top/<name>/`` with two files:

- ``prep.py`` writes the case directory (script, memory images, expected images) with the reference
  model;
- ``args`` holds the plusargs of the run, among them ``+lanes`` and ``+pages``, which pick the build
  (16 and 256 when absent), and ``+max_cycles`` for the watchdog.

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
     - Verilator, Icarus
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

Every 16-lane test passes in Verilator against the integrated ``lmf_top`` with the shared builds, and
``top_regs`` and ``top_reset`` also pass in Icarus. The cycle counts are those of the Verilator runs.
In the 256-lane build for ``make top-target``, Verilator took 293 s and 2.3 GB to write 426 MB of C++,
and compiling that at ``-O1`` took most of an hour on the shared host. The two simulations then took
195 s and 256 s.

.. list-table::
   :header-rows: 1

   * - test
     - cycles
     - result
   * - ``top_regs``
     - 10,817
     - pass, Icarus pass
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
     - pass, Icarus pass
   * - ``top_addr_window``
     - 7,556
     - pass
   * - ``top_abort``
     - 12,110
     - pass
   * - ``top_target_ntt``
     - 51,696
     - pass at 256 lanes
   * - ``top_target_mul``
     - 39,892
     - correct result, 296 cycles against the 284-cycle target

Icarus runs the 16-lane block at about 40 cycles a second (``top_regs`` in 256 s, ``top_reset`` in
626 s), so the other top-level tests name Verilator only in their ``sims`` file. The checker was
brought up against a stub that issues random legal traffic with reset in mid-traffic, and it fired on
an ID out of range and on a misplaced ``WLAST``.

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

Test runs
---------

``make test`` runs ``dv/scripts/run_all.sh``. It lists every test directory of ``dv/unit`` and
``dv/top`` with its simulators, runs the list ``JOBS`` at a time through ``dv/scripts/run_test.sh``
and then the model self-check. It prints one line per test and simulator (``pass``, ``FAIL`` or
``KNOWN`` with the log) and ends with ``N passed, N failed, N skipped``, the line that ``.ci/run``
reads. A test whose preparation or build fails is reported as failed. A test named in
``dv/known_failing.txt`` is reported as ``KNOWN`` and does not fail the run, so a test leaves that list
as soon as it passes.

A unit test is built from its own ``test.f`` and ``sva.f``. The top-level tests share one build of the
harness for each simulator and pair of sizes, in ``build/test/<sim>/lmf_top_<LANES>x<PAGES>/``. The
first test that needs a build makes it while the others wait on its lock, and a failed build fails
every test that uses it. The runner puts those first tests and the Icarus top-level tests at the head
of the list and the other top-level tests at its end.

Verilator runs with ``--binary --timing --assert -O2 -DLMF_SVA`` and one build job per test. The C++
is compiled at ``-O0``, which ``CXX_OPT`` overrides. We chose the level from the following runs, each
with one build job on the shared 8-core host while other builds were running.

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

The nine 16-lane top-level tests run for about 270 s in all at ``-O0``. At ``-O1`` they would run
about five times faster, which does not pay for the extra 270 s of each of the two builds. The unit
simulations take under a second in Verilator. ``make top-target`` builds at ``-O1``, because its
256-lane simulations run for minutes, and splits the model into 16 compiler units.

Lint of ``lmf_top`` at full size takes 322 s, the NTT unit 47 s and every other build a few seconds,
so lint starts with ``lmf_top`` and the rest run beside it. Linting the unit file lists at 16 lanes
would not shorten the run on two cores, and slang rejects ``lmf_dma_store`` at 16 lanes (a shift by
the whole width of its stage register), so the units are linted at full size.

CI time
~~~~~~~

We measured CI with ``taskset -c 0,1 env JOBS=2 bash .ci/run`` on a clean clone of the branch, on the
shared 8-core host at a load of about 17 from other builds. It ended with ``75 passed, 0 failed``.

.. list-table::
   :header-rows: 1

   * - step
     - wall time
   * - ``make lint``
     - 393 s
   * - ``make test``
     - 2,265 s
   * - ``make elab``
     - 527 s
   * - ``.ci/run`` in all
     - 3,190 s

In ``make test`` the two slots were busy for 4,515 s. The top-level tests took 1,996 s of that, of
which the Icarus runs of ``top_reset`` (719 s) and ``top_regs`` (382 s) were the largest share and
the two shared Verilator builds 232 s and 240 s. The 256-lane unit tests followed (``perm_full``
344 s, ``ntt_target`` 208 s, ``mau_target`` 155 s, ``ntt_large`` 135 s), and every other test took
under two minutes. Elab is led by ``lmf_top`` and the permutation unit at 16 lanes.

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
under ``ifdef`` (fault injection) are left out, as is every line that no operator can change. A line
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
