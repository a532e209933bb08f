Microarchitecture
=================

Lomami-FHE runs CKKS, BFV and TFHE work for up to 16 tenants at once. Software writes commands into one
descriptor ring per context in host memory. The block fetches them, expands procedure commands into
micro-operations from a loadable sequence store, issues micro-operations out of order to six kinds of
execution unit, and writes one completion record per job. Operands live in an 8 MB scratchpad as limbs
named by per-context handles. Every datapath result is residue-checked, every SRAM word is SECDED-protected,
and a fault is either retried or contained to the context that owns it.

There is one clock (``clk``, 400 MHz at the ASAP7 slow corner) and one synchronous active-low reset
(``rst_n``). There is no clock-domain crossing inside the block. The ports between units are fixed in the
unit boundaries note, and everything seen at the block's ports and registers is in the interface
specification.

Block diagram
-------------

::

              s_axil                                          irq
                |                                              ^
         +------v------+   reg bus    +-----------+            |
         |  host (AXIL)|------------->|  rel      |------------+
         +------+------+              | watchdog, |  kill / ack to every unit
                |                     | error log |
         +------v------+  ring port   +-----------+
         |  ctx  mgr   |<------------------------------+
         | 16 rings,   |                               |
         | admission   |---desc/param---+              |
         +------+------+                |              |
                | adm / jrel     +------v------+       |
                |                |  cmd  exp   |       |
                |                | seq store,  |       |
                |                | 16 seq.     |       |
                |                +------+------+       |
                |                       | dispatch     |
         +------v------+  bind/ret/rsv +-v-----------+ |
         |  mmu        |<------------->|  sb         | |
         | handles,    |               | 32 entries, | |
         | versions,   |               | 3 issues    | |
         | free FIFOs  |               +--+--+--+--+-+ |
         +--^----------+         issue    |  |  |  |   |
            | translation         +-------+  |  |  +-------+
            |               +-----v+ +----v-+ +v-----+ +--v---+ +------+ +------+
            +---------------| mau  | | ntt  | | perm | |scale | | dma  | | key  |
                            +--+---+ +--+---+ +--+---+ +--+---+ +-+--+-+ +-+--+-+
                               |        |  twiddles     |         |  |     |  |
                            +--v--------v--------v------v---------v--+-----v+ |
                            |        spm: LANES x 4 banks, SECDED, scrub     | |
                            +-----------------------------------------------+ |
                                                        m_axi_data <--+       +--> m_axi_key

Data organization
-----------------

- A word is a canonical residue in [0, q) for a prime 2^20 < q < 2^31 with q = 1 mod 2N.
- A row is ``LANES`` words. Lane c of every unit and of the scratchpad handles word c of a row, so most
  traffic needs no lane crossing.
- A page is 4 rows. Row j of a limb is in bank j mod 4 of the page that holds it. At full size a page is
  1,024 words and a limb of degree N takes N/1,024 pages.
- A handle is an 8-bit per-context name for one limb. A version is one written copy of a handle's limb.
  Writers always write a new version into fresh pages, and a version is freed when its last reference
  drops.
- Multiplication is Montgomery with R = 2^32. Scalars, twiddles and N^-1 are supplied in Montgomery form,
  so a scalar or twiddle product is exact, and an element-wise product of two limbs carries a factor
  R^-1 that software folds into one operand (usually the key).

Command flow
------------

1. The host programs a context and writes its tail doorbell. The context manager fetches descriptors
   through the ring port of the data DMA into a per-context queue.
2. JOB_BEGIN joins the admission queue after its context's previous job has completed. Admission reserves
   the declared peak from the free pool in arrival order across contexts, then fetches the parameter
   block into the context's slot in the expander.
3. The expander runs one sequencer per context. It emits one micro-operation per cycle, round robin among
   contexts with window credit, attaches the prime constants of the parameter set and checks handle
   ranges, degrees, primes and host address windows.
4. The scoreboard binds every operand at dispatch, in program order, through the memory manager. Sources
   name the version written by the youngest older writer of the handle, and each writer gets a new
   version. The binding holds a reference on every version until the entry retires.
5. An entry issues when its sources are produced clean (RAW), older writers of its destination have
   retired (WAW), no older FENCE of the context is open, and, for a writer, its destination and scratch
   pages fit the context's remaining reservation. Up to three entries issue per cycle, oldest first within
   a context and round robin across contexts.
6. Units translate operand blocks through their own port of the memory manager and stream rows through
   the scratchpad. A destination block's pages are allocated on its first translation.
7. A unit completes with a status. A first ``ST_RESIDUE`` or ``ST_TWIDDLE`` reissues the entry in
   place. Any other status retires it. A clean retire commits the destination version to its handle.
8. JOB_END retires when every older entry of its context has retired. The context manager then unmaps the
   context's handles, returns the reservation, and writes the completion record.

Binding at dispatch
-------------------

The plan bound sources at issue and needed a write-after-read wait so that a younger writer could not be
granted before an older reader had taken its version. We bind at dispatch instead. Dispatch is in
program order and one micro-operation per cycle, so one binding port serves it, and the three issue
ports need no memory-manager access except the reservation check. A reader's reference then exists
before any younger writer of its handle is even dispatched, so write-after-read needs no wait at all.
FREE is bound as a writer whose new version is empty. Its retire unmaps the handle, and the old version
lives on while any older reader still references it.

The port takes a micro-operation before it is bound and the result comes back later by tag, so dispatch
runs ahead of the binding. With nothing to bind, the rate is one micro-operation per cycle for the
block. With limbs, it is one limb step per cycle, and the next micro-operation's first step follows the
previous one's last step in the next cycle.

Faults and containment
----------------------

.. list-table::
   :header-rows: 1

   * - event
     - action
   * - scratchpad single error
     - corrected in the data, counted, written back by the scrubber
   * - residue or write-port check failure, first
     - entry reissued in place from the same source versions into the same destination pages
   * - the same, second
     - context fault
   * - uncorrectable operand word
     - result written as poison, context fault
   * - uncorrectable streamer word
     - slot or half invalidated and refetched, bound operations reissued once
   * - AXI error response
     - context fault charged to the burst's owning context
   * - host address outside the context's windows
     - context fault before any burst is issued
   * - watchdog expiry, bad descriptor, host abort
     - context fault with its own code

The reliability unit sequences a context kill. The context stops fetching, the expander and
scoreboard drop its queued work, and every unit stops the context's operation at its next row and
acknowledges. No acknowledge of the context manager, the expander or the scoreboard waits for a ring
burst, a window slot or another context's dispatch. The DMA and the streamer complete the context's operations as aborted once only bursts
on the bus are left, mark those bursts discard and acknowledge without waiting for them. The memory
manager then returns the context's pages a block of 8 per cycle. A kill therefore never waits for
memory, and the kills of several contexts follow one another, each within a few hundred cycles.

The bursts drain afterwards with read data discarded. The DMA and the streamer show each context that
still has a burst out in ``ctx_bursts``, and the context manager writes the fault record only once
the context's own bit has cleared, so no late write of a dead job can land in a buffer the host has
handed on. A fault reaches the context manager through ``fault_wait`` two cycles after its report,
before its kill starts. From then on the context takes no descriptor, and a JOB_END that retires
gives no OK record, so the faulted job ends with the fault record and the fault cannot reach the
context's next job.

Constants and poison
--------------------

A per-operation constant is applied to every word of a row, so an upset in it would change a whole
row while every word still matched its own residue. We therefore give every constant a residue
modulo 127 where it leaves SECDED protection and carry that residue with it to the register that
feeds the datapath. The expander forms the residues and sends them in the ``QRES``, ``MRES``,
``CRES`` and ``IRES`` fields of the micro-operation. The scoreboard keeps them in the window entry
with the rest of the micro-operation and never looks at them.

.. list-table:: Where each residue is formed and checked
   :header-rows: 1

   * - constant
     - residue formed from
     - checked by
   * - ``Q``
     - the decoder output of the parameter RAM, in the expander's last stage
     - the guard of the MAU, NTT and scaling slots
   * - ``MU``
     - the decoder output of the parameter RAM (all 64 bits)
     - the guard of the scaling slots
   * - ``CNST`` from ``NINV`` or ``R2``
     - the decoder output of the parameter RAM
     - the operand check of the multiplier lane, or the prediction of the adder (``SADD``)
   * - ``CNST`` given by a descriptor or a sequence entry
     - the decoder output of the descriptor store, in the expander's decode stage, then selected
       with the value
     - the same
   * - ``IMM``
     - the sum of base and index in the expander's operand stage
     - the guard of the scaling slots, and the scaling lanes for ``RDIV`` and ``QREM``
   * - twiddle words
     - the decoder output of the streamer's slot RAM
     - the operand checks of the NTT unit's twiddle multipliers

The registers on the path are these:

- in the expander, the decoded descriptor words and their residues, the constant and its residue in
  the operand stages, the assembled micro-operation and the output FIFO
- in the scoreboard, the window entry and the issue offer
- in a unit, the slot registers that hold the constant and the registers between them and the lane
  ports
- for twiddles, the streamer's read register, the NTT unit's lane-vector buffers and its row-factor
  queue

Each unit slot keeps the carried residues next to the constants. A guard forms the residue of every
held constant register in each cycle and compares it with the carried one. The comparison is
registered, and a mismatch while the slot is valid marks the operation as a residue failure in the
cycle after that, so it completes with ``ST_RESIDUE`` and is reissued once. A constant that reaches a
lane as an operand (``CNST`` in the MAU and in the NTT unit's scaling pass, twiddles, and the scaling
multiplier) also comes with its carried residue, which the lane's own operand check or adder
prediction compares. Values that a slot derives during its setup (the MAU's one and minus one, the
scaling unit's B^l, floor(q/2) and digit offsets) get residues there. floor(q/2) takes its residue
from the carried residue of q (``(res(q) - 1) * 64 mod 127``, since 64 is the inverse of 2 and q is
odd), so the register that holds it is covered too.

``QINV`` has no residue. Every Montgomery lane checks that the low half of T + m*q is zero, and that
fails for any value that does not belong to q. The MAU uses only the high word of ``MU`` (floor(2^32
/ q)), and its setup rejects every other value through the identity and range checks on one. The
decomposition base and level count of the scaling unit are copies of ``IMM`` bits, so they are
compared with the ``IMM`` register, and the window width with their product.

The sign and page index that the staging step of ``AUTO_COEF`` attaches to each word cross the
permutation unit's lane network and rotator beside the word, outside its residue. They carry an
even parity bit formed in the staging step and checked where they enter the negating subtractor, so
an upset on the way fails the operation with ``ST_RESIDUE``. A flipped page bit can name a page
outside the destination, so a lane whose tag fails is also left out of the row's write enables, and
its word is written by the reissue. From the check on, the page index and the drop flag ride in the
subtractors' meta fields, which have no check. Other operations leave these fields zero and do not
read them.

Poison
~~~~~~

The scratchpad sends a poisoned word with bit 0 of its residue inverted. The inverted residue is
always one away from the residue of the data modulo 127, so an upset that clears the poison bit
anywhere between the decoder and the next consumer leaves a word that fails the next residue check:
the multiplier's operand check, an adder's prediction, the DMA's store check or the scratchpad's write
recheck. Poisoned words are never checked, so the offset does not change how poison itself is
handled.

A unit records poison for its completion status at one point: the read in the NTT unit, the lane
output in the MAU and the scaling unit, and the write buffer in the permutation unit. Up to that
point a lost poison bit is caught by the offset residue and the operation is reissued. After it the
operation completes with ``ST_UNCORR``, which ranks above ``ST_RESIDUE``, and its destination is
never committed, so a poison bit lost there cannot make the result good either.

A poison bit set by an upset on a good word is reissued where it can be told apart:

- After the last check of a unit it reaches the scratchpad write port with a matching residue, and
  the write port fails it (see Writes under Banked scratchpad).
- In the MAU lane the poison bit rides in the meta fields of the multiplier and the adder, whose
  parity fails on the upset. Because a poisoned operand also fails the multiplier's operand check,
  that failure alone cannot tell the two apart. The lane therefore keeps a second copy of the bit in
  its own delay chain of ``MUL_LATENCY`` + 2 registers. The lane reports an uncorrectable word only
  when both copies are set, fails with ``ST_RESIDUE`` when they differ, and sends the word out
  poisoned when either is set.

Limits
~~~~~~

- ``IMM`` gets its residue after the expander's index arithmetic, so the descriptor word and the
  base register ahead of it are not covered. The same holds for the gadget word that a sequence
  entry can select as ``CNST``, which is built from header fields in the expander.
- The scaling unit's setup registers for the digit offset, 2^(b*l) and B/2 hold their values for one
  cycle before their residues are formed.
- The scaling lanes take their stage constants from copy registers, one per group of 16 lanes,
  loaded a stage ahead from the slot of the word in the stage before. The guard compares the slot
  registers only, so an upset in a copy is caught only by the lane check that uses that value, and
  only for the words of that cycle.
- ``ADDR``, ``STRIDE``, the permutation exponents and the monomial and sample indices are not
  covered. This includes the exponent of an indirect monomial once it has passed its residue check
  and left the fetch.
- An upset that sets the poison bit of a good word ahead of a unit's poison point in the NTT unit,
  the scaling lanes or the permutation unit still faults the context with ``ST_UNCORR`` instead of
  a reissue. The MAU lane and every path after a unit's last check are covered.

Verification
~~~~~~~~~~~~

Upsets are made by the testbench alone. A field of a micro-operation is flipped after the bench has
formed its residue, which is what an upset anywhere between the expander and the unit delivers, and
a slot register is flipped in place by a hierarchical assignment while rows stream. Every case
expects ``ST_RESIDUE`` and is then reissued with ``iss_retry`` and checked against the reference.

.. list-table::
   :header-rows: 1

   * - test
     - cases
   * - ``mau``
     - Q and CNST of the micro-operation, the slot's q, CNST and both carried residues, on ADD, MUL,
       SMUL and SADD at several bit positions; a poisoned source word whose poison bit is lost at the
       read port (``ST_RESIDUE``), then read poisoned on the reissue (``ST_UNCORR``, result poisoned);
       the poison bit of the adder's meta register set in one lane (``ST_RESIDUE``, then clean)
   * - ``perm``
     - a page, sign or parity bit of one lane's tag flipped in the lane network's output register
       during ``AUTO_COEF`` (``ST_RESIDUE``, then clean)
   * - ``ntt``
     - Q and CNST of the micro-operation, the slot's q, N^-1 and both carried residues, forward for
       q and inverse for N^-1; one twiddle word flipped after the streamer's decoder in two beats
   * - ``scale``
     - Q, IMM and MU of the micro-operation; the slot's q, MU, IMM, their carried residues, base,
       level count and window width; floor(q/2) and the effective multiplier after setup; on
       ``RDIV``, ``QREM`` and ``DECOMP``
   * - ``key``
     - every twiddle word read carries the residue of its data; a bit flipped in the read register
       leaves a mismatching pair
   * - ``spm``
     - every poisoned word read carries the residue of its data with bit 0 inverted; a poison bit
       written on a matching residue raises ``spm_wr_err`` and is stored as poison, one written on
       a residue one off or further off does not
   * - ``dma``
     - a store that meets a poisoned word whose poison bit was lost fails with ``ST_RESIDUE`` and
       issues no burst for the row
   * - ``cmd``
     - the residue fields of every dispatched micro-operation, from the test's own reference

The short lists that Icarus runs for ``mau`` and ``scale`` keep one bit position of each target.
The ``ntt`` short list has none of these cases, so they run in Verilator only.

MAU streams
-----------

The MAU has four scratchpad streams: ``SRC0``, ``SRC1`` and ``SRC2`` reads on ``SPM_P_MAU_RD0`` to
``RD2`` and the ``DST`` write on ``SPM_P_MAU_WR``. A read stream raises a row only while it holds a
credit (``READ_DEPTH`` = 8 rows of buffer), and the write stream only while a result row of its
operation is queued. Before a stream raises a row it claims that row's bank in ``lmf_mau_banks``, so
the unit's own requests never meet on a bank. A request that the scratchpad held off keeps its bank
and claims first. The new requests then claim in one of two orders:

- the read streams in operand order, then the write stream, while the result reservation is below
  ``RESULT_DEPTH`` - 2 rows
- the write stream, then the read streams, once the reservation has reached that level

A stream that finds its bank claimed waits one cycle and thereby slips by one row against the
streams that claimed before it. Row j of every limb lives in bank j mod 4, so the streams of a
product run without conflict once the write is two or three rows, modulo 4, behind ``SRC0`` and
``SRC1`` is one row behind ``SRC0``. Where the write settles depends on the distance in rows from
the reads to the write, which is the lane latency plus the buffers between them.

Normally the write claims last. It then slips until it reaches a free bank, at most twice for a
product and three times for ``MAC``, and each slip leaves one more row in the result queue. The
queue keeps that row for the rest of the operation, so the reads never lose a cycle and the write
never meets them again. This holds for any lane latency. If the write claimed first in this state,
every collision would fall on a read, and its bubble would reach the write a lane latency later and
shift it back onto the same bank, costing a cycle each time.

When the write falls far behind (its destination translation allocates pages while the reads run
ahead), the reservation reaches ``RESULT_DEPTH`` and the lanes fire only as the write takes rows.
Reads, lanes and write then move in lock step, and a write slip only delays the reads by the same
cycle, so it cannot change their distance. The write claims first in this state, and the reads,
whose buffers hold rows, slip instead.

The result queue holds ``RESULT_DEPTH`` = ``LANE_LATENCY`` + 8 rows, counted from the cycle a row
fires, so it covers the lanes, the write request and the slips. ``LANE_EXTRA_STAGES`` adds output
registers to every lane (0 in the shipped design). The test builds ``mau_target_deep`` and
``top_mul_rate_deep`` set it to 2 and hold the product to the same 284 cycles.

The ``mau`` unit test covers the lock step with nine back-to-back products of 256-row limbs,
destination translations of 14 cycles and source translations of 4, and holds the last eight to 284
cycles each. They take 274 cycles each in Verilator and in Icarus.

MAU field copies
----------------

Every field that the lanes read from an operation slot reaches them through a copy register per
group of 16 lanes (``lmf_mau_copies``), so no register or gate of the slots drives more than one
group. The entry copies hold q with its carried residue, ``QINV``, ``CNST``, one and minus one with
their residues, and a control word of the operand-use bits, the swap, both select codes and the
slot's poison flag. They load in every cycle from the slot of the row at the head of the ``SRC0``
buffer, and a row fires only when the copies were loaded for its slot in a cycle in which that slot
could fire. A change of slot between two rows therefore leaves one cycle without a row.

The adder takes its modulus a multiplier latency after the row fired, so a second copy of q per
group loads from the slot of the row one stage ahead of the adders in the row pipe.

The lanes form the residue of their modulus at the port, so an upset modulus copy would give a
consistent wrong result that no lane check sees. Each group therefore compares the residue of both
modulus copies with the carried residue, and the control word with a parity bit loaded beside it.
A mismatch under a firing row, or under a row entering the adders, marks that row's slot with
``ST_RESIDUE`` in the next cycle. The words with a carried residue are checked by the multiplier's
operand check, and ``QINV`` by its low-half check, as in the slots.

The ``mau`` unit test flips each kind of copy (entry modulus, adder modulus and three control bits)
under a live row and expects ``ST_RESIDUE`` and a clean reissue. The poison and operand-use bits are
not flipped. A flip of the poison copy poisons that group's row, and a flip of a use bit can take
the poison bit of an unused buffer head, so the operation ends with ``ST_UNCORR`` and faults the
context, as a flip of the slot's own poison flag does.

Words read ahead of a stream
----------------------------

``MONO_INDIRECT``, ``MONO_SUB_INDIRECT`` and ``MAC_BROADCAST`` need one scratchpad word before their
rows can be formed: the exponent in the permutation unit, and the multiplier w in the MAU. Both units
read it with one shared module, ``lmf_word_fetch``, which runs once per operation and not per limb.

Word fetch
~~~~~~~~~~

The fetch takes the word index w (``IMM mod N``) and works in these steps, each ending in a register:

1. a translation request for limb 0, block ``(w / LANES) / 32``, held until the port takes it
2. the answer, from which page entry ``(w / LANES) / 4 mod 8`` is kept
3. a read request for that page and bank ``(w / LANES) mod 4``, raised only when the owner of the port
   allows it, and held until the port takes it
4. the row, due ``LMF_SPM_RD_LATENCY`` cycles after the grant and counted by the fetch's own shift
   register, from which each group of 16 lanes gives up its candidate word
5. the word, picked among the groups
6. the residue check of the word against its carried residue, skipped for a poisoned word

A pick among 256 lanes is therefore two 16-input multiplexers with a register between them, and no path
crosses the row. A translation error ends the fetch after step 2 with ``xlt_failed``. The fetch has no
kill input. Every step is bounded, so a kill is honoured by the unit once the word is in.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``start``, ``start_index``
     - in
     - 1, 16
     - begin a fetch of word ``start_index`` of the limb, only while idle
   * - ``xlt_valid``, ``xlt_ready``, ``xlt_block``
     - out, in, out
     - 1, 1, 7
     - translation request, held until taken
   * - ``xlt_answer``, ``xlt_pages``, ``xlt_err``
     - in
     - 1, 88, 1
     - the answer to the fetch's own request
   * - ``rd_want``, ``rd_go``
     - out, in
     - 1, 1
     - the fetch wants the read port, and the port will be free in the next cycle
   * - ``rd_valid``, ``rd_ready``, ``rd_bank``, ``rd_page``, ``rd_data``
     - out, in, out, out, in
     - 1, 1, 2, 11, ``LANES`` x 40
     - read request, held until taken, and the port's read data
   * - ``done``
     - out
     - 1
     - one-cycle pulse, the result below is valid
   * - ``word``, ``poison``, ``residue_bad``, ``xlt_failed``
     - out
     - 40, 1, 1, 1
     - the word with its residue and poison bit, and the outcome
   * - ``busy``
     - out
     - 1
     - from ``start`` to ``done``

Permutation unit
~~~~~~~~~~~~~~~~

The operation control accepts an indirect monomial into a fetch state instead of its setup state. The
fetch owns the unit's translation and read ports while it runs. The translation and read sequencers
are idle then, because they start only on the operation's own accept, which the control gives after
the word is in. The immediate fields (the rotation, the row offset and the masked index) are then
loaded from the word exactly as ``MONO`` loads them from ``IMM``, so the rows run as for ``MONO`` or
``MONO_SUB``. The translation sequencer goes inactive after its last limb and after a stop, because
it would otherwise open a limb of the new operation as soon as its count allowed one, in the middle
of the fetch. Answers and read data that belong to the fetch are kept from the sequencers.

A poisoned word sets one register that forces the poison bit of every word entering the write buffer,
which then reports ``ST_UNCORR`` as for any poisoned word. A residue mismatch, a translation error or a
kill ends the operation without rows. Ahead of its rows the operation waits for one translation
round trip, one row read and three register steps. We have not measured this time on its own.

MAU
~~~

``MAC_BROADCAST`` is decoded as ``MAC`` without operand b: the multiplier takes the slot's constant,
and the addend is operand c. Its ``SRC1`` rows go through the stream that reads ``SRC0`` for every
other opcode, so they lead the lanes as operand a and the unit's rule that rows fire in the order of
operand a holds. That stream still names ``OPND_SRC0`` in its requests, and the top level rewrites the
operand to ``OPND_SRC1`` when the request's tag belongs to a ``MAC_BROADCAST`` slot (or to the
operation being accepted), since tags are unique among operations in the unit.

The word is fetched by ``lmf_mau_bcast``, which keeps a pending flag, the index and the tag per slot
and runs one fetch at a time. Its translation request is a fifth requester of the unit's translation
arbiter and always counts as urgent. Its read uses ``SPM_P_MAU_RD1``, which a ``MAC_BROADCAST`` does
not use for its own rows. The fetch asks for the port while the ``SRC1`` stream of the other slot holds
no stalled request, and that stream may not raise a new one while the fetch wants or holds the port.
The read data reaches the ``SRC1`` row buffer only through that stream's own grant count, so the
fetch's row never enters it.

The word and its residue are written into the slot's constant registers, where ``SMUL`` keeps
``CNST``, and a pending slot may not fire rows and counts as busy, so it can neither start nor
complete before its word is in. The word reaches the lanes through the field copies (see MAU field
copies), which load from the slot registers in every cycle. The pending flag stays set for one cycle
after the word is written, so the copies hold it before the first row fires. A poisoned word sets
the slot's poison flag, which is ORed into the poison bit of operand a at every lane, so every result
word is poisoned and the lane outputs report ``ST_UNCORR``. A residue mismatch marks the slot with
``ST_RESIDUE``, and the multiplier's operand check fails on every row as well. A translation error
halts the slot as any translation error does.

Verification
~~~~~~~~~~~~

Expected values come from the reference model (``monomial_mul``) in the ``perm`` test and from the
test's own Montgomery arithmetic in the ``mau`` test. The scratchpad models of both benches can send a
word with its residue one off, which stands for an upset between the decoder and the fetch.
``lmf_word_fetch_chk`` holds the fetch's handshakes, its single translation and read, and the order of
its steps, and ``lmf_fetch_share_chk`` holds that a fetch and the streams never use a port together.

.. list-table::
   :header-rows: 1

   * - test
     - cases
   * - ``perm``
     - both opcodes at N = 1,024, 2,048 and 4,096 with exponent words 0, N, 2N - 1, 2N, q - 1 and
       random, at word indices 0, N - 1, ``LANES`` - 1, ``LANES`` and random, with ``IMM`` below N, at
       N and above 2^30, runs of one to three limbs; a poisoned exponent (every word of two limbs
       poisoned, ``ST_UNCORR``); an exponent with a bad residue (``ST_RESIDUE``, then a clean
       reissue) and one with a bad residue on a neighbouring word (clean); a translation error on the
       exponent; a kill during the fetch; back-to-back operations with their own exponents
   * - ``mau``
     - w of 0, 1, q - 1 and random, ``IMM`` below N, at N and above 2^29, runs of one to three limbs;
       two ``MAC_BROADCAST`` in flight with ``MUL`` and ``MAC`` beside them; accumulation in place;
       a poisoned w (``ST_UNCORR``, every word poisoned); a w with a bad residue (``ST_RESIDUE``,
       then a clean reissue); a translation error; a kill during the fetch with another context's
       ``MAC_BROADCAST`` running
   * - ``cmd``
     - decode of the three opcodes with ``SRC1`` or ``SRC0`` as one handle at the top of the handle
       space, a run of eight limbs over the top (``LMF_FAULT_HANDLE``), a degree mismatch
       (``LMF_FAULT_PARAM``)

The Icarus lists of ``perm`` and ``mau`` keep a subset of these cases. At 16 lanes the pick has one
group, so its second step is exercised by the ``word_fetch`` test, which runs the fetch at 256 and at
16 lanes against its own translation and row models. It covers the first and last words of a row, a
page, a block and the 65,536-word limb, 400 random indices with poisoned, residue-corrupted and clean
words and translation errors, random stalls on both ports and a reset in mid-fetch. The 256-lane
``perm_full`` test does not include the indirect cases.

NTT unit
--------

Operation
~~~~~~~~~

A micro-operation (``LMF_OP_NTT_FWD`` or ``LMF_OP_NTT_INV``) names ``CNT + 1`` limbs of one degree
and prime, the table address in ``ADDR``, ``Q``, ``QINV`` and, for the inverse, ``CNST``. At
acceptance the unit requests the table from the streamer. Once the streamer has answered with a slot
and the slot holds a clean fill, the unit reads the header beat, loads the first pass's lane vectors
and starts reading rows.

* Steps run pass-major: pass 0 of every limb, then pass 1 of every limb, and so on. Limb ``i`` of an
  operand is translated with ``xlt_req_limb = i``. Interleaving the limbs keeps the pipeline busy at
  small degrees, where one limb's pass is shorter than the pipeline.
* Each step translates its read operand and its write operand, block by block, one step ahead of
  the reads.
* A row of a later pass is read only after the previous pass of the same limb has had that row's
  write accepted by the scratchpad, so the order of passes holds whatever the grants do.
* Lane vectors are double-buffered by pass and row factors are queued eight groups ahead, so passes
  run back to back.

At 256 lanes the latency from the last read of a group to its last write is about 51 cycles:
3 of scratchpad read, 2 of gather, 9 of twiddle multiplier, 7 more chunks, 28 of butterflies and
2 of write buffer. A 65,536-point forward transform takes ``8 x 512`` cycles of passes plus that
fill, the translation of the first step, the header read and one lane-vector load, plus the table
fill when the slot is cold.

.. list-table:: Measured, 65,536-point forward transform at 256 lanes, issue to completion
   :header-rows: 1

   * - case
     - cycles
     - target
   * - table already in its slot
     - 4,201
     - 4,800
   * - cold slot, fill of 400 to 512 cycles (467 in this run)
     - 4,669
     - 4,800

Queued operation
^^^^^^^^^^^^^^^^

The unit holds the running operation and one queued operation (``iss_ready`` is low while both slots
are taken). The queued operation's table is requested at its acceptance, so it is normally in a slot
before the running operation ends. It starts reading once the running operation has issued its last
read, while the running operation's last rows are still in the pipeline. Completions carry their
own tags and may come in either order when one of the two is aborted.

Kill
^^^^

While ``kill_valid`` names the context of an operation in the unit:

* a queued operation of that context never starts and completes with ``ST_ABORTED``;
* the reading operation stops issuing reads at the end of its current group (at most three more
  rows), its remaining results are dropped instead of written, and it completes with
  ``ST_ABORTED`` once its rows have left the pipeline;
* an operation that has finished reading drops its remaining writes and completes with
  ``ST_ABORTED``.

``kill_ack`` is high while ``kill_valid`` is high and no operation of ``kill_ctx`` is left, one
cycle after the last such completion. An operation of that context issued during the kill is taken
and completed at once as aborted. A table request of an aborted operation is still matched with its
response, and the slot is released at completion.

Retry
^^^^^

A reissue (``iss_retry``) needs nothing special. The source version is never written, and the memory
manager returns the same destination and scratch pages, so the rerun writes the same pages from the
same inputs.

Errors
^^^^^^

Every read row carries residues from the scratchpad decoder. Every twiddle and scaling multiplier
and every butterfly checks its residues, and the write port rechecks every row. Twiddle words come
with the residues that the streamer formed at its slot decoder (``tw_rd_res``), and N^-1 with the
residue carried in ``CRES``. A guard compares each slot's q register with ``QRES`` in every cycle.
Poison is carried per word: a butterfly with a poisoned input poisons both outputs.

.. list-table:: Completion status
   :header-rows: 1

   * - event during the operation
     - status
   * - kill of its context
     - ``ST_ABORTED``
   * - ``tw_slot_err`` on its slot before it starts (it does not start)
     - ``ST_BUSERR``
   * - a poisoned word in a read row, or ``xlt_rsp_err``
     - ``ST_UNCORR``
   * - ``tw_rd_uncorr``
     - ``ST_TWIDDLE``
   * - ``out_err`` of a multiplier or butterfly, ``spm_wr_err``
     - ``ST_RESIDUE``
   * - none of these
     - ``ST_CLEAN``

When several apply, the status highest in the table wins. After ``tw_rd_uncorr`` the unit stops
reading the slot and ends the operation at its next group, as for a kill, but completes it with
``ST_TWIDDLE``. The twiddle loader keeps this flag apart from its multiplier check, because the
scoreboard needs it to report ``LMF_FAULT_TWIDDLE`` when the reissue fails too. After
``xlt_rsp_err`` the unit never uses the failed block's pages, stops reading at the end of the
current group, drops the operation's remaining writes as for a kill, and completes it with
``ST_UNCORR`` once its rows have left the pipeline. A degree that the lane count cannot hold
completes at once with ``ST_UNCORR``.

Interface
~~~~~~~~~

The unit has the execution-unit ports of the unit boundaries note. Its scratchpad ports are kept
apart by name: ``spm_rd_req_*`` and ``spm_rd_rsp_*`` for ``SPM_P_NTT_RD``, ``spm_wr_req_*`` and
``spm_wr_err`` for ``SPM_P_NTT_WR``.

.. list-table:: Scratchpad ports
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``spm_rd_req_valid``, ``spm_rd_req_ready``
     - out, in
     - 1
     - read request and grant
   * - ``spm_rd_req_write``
     - out
     - 1
     - always 0
   * - ``spm_rd_req_bank``, ``spm_rd_req_page``
     - out
     - ``BANK_W``, ``PAGE_W``
     - row address
   * - ``spm_rd_rsp_valid``, ``spm_rd_rsp_rdata``
     - in
     - 1, ``LANES`` x 40
     - read data, ``SPM_RD_LATENCY`` cycles after the grant
   * - ``spm_wr_req_valid``, ``spm_wr_req_ready``
     - out, in
     - 1
     - write request and grant
   * - ``spm_wr_req_write``
     - out
     - 1
     - always 1
   * - ``spm_wr_req_bank``, ``spm_wr_req_page``
     - out
     - ``BANK_W``, ``PAGE_W``
     - row address
   * - ``spm_wr_req_wen``, ``spm_wr_req_wdata``
     - out
     - ``LANES``, ``LANES`` x 40
     - all lanes enabled, data with residues and poison
   * - ``spm_wr_err``
     - in
     - 1
     - write-port recheck failed, ``SPM_WR_LATENCY`` cycles after the grant

The unit uses the twiddle service as follows.

* One request per operation, in acceptance order, with ``tw_req_beats`` from the table above. The
  unit expects exactly one ``tw_rsp_valid`` for every accepted request, also when the operation's
  context is killed before the fill.
* ``tw_rd_valid`` only for a slot whose ``tw_slot_ready`` is high, at most one beat per cycle, with
  the data taken two cycles later.
* ``tw_release_valid`` in the cycle after the operation's completion.

After reset every control register is cleared, ``iss_ready`` is low for the first cycle, and
nothing of an operation that was running survives. The unit sends no request in reset or in the
first cycle after it.

Verification
~~~~~~~~~~~~

The unit tests use their own bench with models of the scratchpad ports (random grants, bank
conflicts between the two ports, fixed read latency, residues and poison), of translation (random
latency) and of the twiddle service (two slots with tags, random fill delay, forced uncorrectable
beats and error fills). Expected values come from a NumPy reference in the test's ``prep.py``,
which evaluates a plain radix-2 DFT of the ``psi``-weighted input and is spot-checked against direct
evaluation, and products from a schoolbook negacyclic product.

.. list-table:: Unit tests
   :header-rows: 1

   * - test
     - LANES
     - content
     - simulators
   * - ``ntt``
     - 16
     - 1,024 to 4,096 points forward, inverse, round trip and product; a batch of four limbs; a
       queued operation of another degree and prime; kill of a running and a queued operation;
       forced residue failure and retry; single-bit upsets of q, N^-1 and their residues in the
       micro-operation and in the slot registers, and of a twiddle word after the streamer's
       decoder, each failing and then retried clean; uncorrectable twiddle beat (``ST_TWIDDLE``)
       and its clean reissue, error fill, write-port recheck failure, poisoned input;
       ``xlt_rsp_err`` on a source, destination or scratch block at eight points, with every read
       and write checked against the pages of good answers, a limb of another context at page 0
       left intact and the queued operation of another context correct
     - Verilator; Icarus runs a short list (one forward, a round trip, a kill, a retry, an
       uncorrectable twiddle beat and its reissue, a translation error on a scratch block)
   * - ``ntt_large``
     - 16
     - 8,192 to 32,768 points forward, inverse and round trip, products up to 16,384 points; at
       65,536 points a round trip and a product against the negacyclic fold of one Python integer
       product (Kronecker substitution), every transform in place with the other limb as scratch,
       because two limbs fill the 2,048 pages
     - Verilator
   * - ``ntt_target``
     - 256
     - 65,536 points forward cold and prefetched against 4,800 cycles, result checked, then
       the inverse back to the input
     - Verilator

Common library
--------------

The common library holds the residue generator, the SECDED code, the FIFO, the arbiter, the skid
buffer and the two RAM wrappers that every unit shares. The modules are Verilog-2005. The FIFO,
the arbiter and the skid buffer run on ``clk`` with the synchronous active-low reset ``rst_n``,
the RAM wrappers have a clock but no reset, and the code and residue modules are combinational.

Residue generator (lmf_res127)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lmf_res127`` returns the residue of an unsigned word modulo 127. It splits the word into 7-bit
chunks from bit 0 up (the top chunk padded with zeros), adds them, folds the sum twice with
end-around carry and maps 127 to 0, so the result is always canonical (0 to 126). It is purely
combinational.

=============  =========  ===========  =============================================
Port           Direction  Width        Description
=============  =========  ===========  =============================================
``value``      input      ``WIDTH``    unsigned word
``residue``    output     7            ``value`` mod 127, in 0..126
=============  =========  ===========  =============================================

``WIDTH`` defaults to 32 and may be 1 to 448. Past 448 bits two folds no longer suffice, and
this is not caught at elaboration.

Write-port recheck (lmf_res_check)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lmf_res_check`` recomputes the residue of a 32-bit word with ``lmf_res127`` and compares it with
the residue that travelled with the word.

=============  =========  =====  ======================================================
Port           Direction  Width  Description
=============  =========  =====  ======================================================
``data``       input      32     data word
``residue``    input      7      carried residue, canonical
``mismatch``   output     1      asserted when ``data`` mod 127 differs from ``residue``
=============  =========  =====  ======================================================

A carried residue of 127 is not canonical and always mismatches. Any single-bit upset in
``data`` or in ``residue`` asserts ``mismatch``, because 2^k is never a multiple of 127.

SECDED code (lmf_secded_enc, lmf_secded_dec)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scratchpad and the control RAMs use a (39,32) Hsiao code. A codeword holds the data in
``code[31:0]`` and the seven check bits in ``code[38:32]``. Check bit i is the XOR of the data
bits whose H column has bit i set. The check columns are the unit vectors, and the 32 data
columns are weight-3 vectors. The all-zero word is a valid codeword, which the scrubber uses for
its initial fill.

=============  =========  =====  ==============================================
Port           Direction  Width  Description
=============  =========  =====  ==============================================
``data``       input      32     word to encode (``lmf_secded_enc``)
``code``       output     39     ``{check[6:0], data[31:0]}``
=============  =========  =====  ==============================================

=============  =========  =====  ==================================================
Port           Direction  Width  Description
=============  =========  =====  ==================================================
``code``       input      39     codeword as read (``lmf_secded_dec``)
``data``       output     32     corrected data
``single``     output     1      one bit was in error and has been corrected
``double``     output     1      the word is uncorrectable
=============  =========  =====  ==================================================

H matrix
^^^^^^^^

The data columns are the 35 weight-3 subsets of the seven check bits in lexicographic order,
leaving out {0,1,5}, {2,3,6} and {4,5,6}, so that each check bit covers 14 data bits (bits 0 to
4) or 13 (bits 5 and 6). The table gives each column as ``check[6:0]``.

========  =========  ========  =========  ========  =========  ========  =========
Data bit  Column     Data bit  Column     Data bit  Column     Data bit  Column
========  =========  ========  =========  ========  =========  ========  =========
0         0000111    8         0011001    16        0100110    24        0011100
1         0001011    9         0101001    17        1000110    25        0101100
2         0010011    10        1001001    18        0011010    26        0110100
3         1000011    11        0110001    19        0101010    27        1010100
4         0001101    12        1010001    20        1001010    28        1100100
5         0010101    13        1100001    21        0110010    29        0111000
6         0100101    14        0001110    22        1010010    30        1011000
7         1000101    15        0010110    23        1100010    31        1101000
========  =========  ========  =========  ========  =========  ========  =========

Decoding
^^^^^^^^

The decoder forms the syndrome (recomputed check bits XOR received check bits) and compares it
with every column. It is one combinational block. Decode and residue together synthesize to about
1.5 ns at the ASAP7 slow corner before placement, so the read port can form the residue in the
decoder stage.

==================================  ===============================  ==========  ==========
Syndrome                            ``data``                         ``single``  ``double``
==================================  ===============================  ==========  ==========
zero                                ``code[31:0]``                   0           0
equal to data column j              ``code[31:0]`` with bit j        1           0
                                    inverted
a single bit (check bit in error)   ``code[31:0]``                   1           0
any other value                     ``code[31:0]``, not corrected    0           1
==================================  ===============================  ==========  ==========

Every double error has an even-weight syndrome and so decodes as uncorrectable. Three or more
errors can decode as clean or as a single error, as in any SECDED code.

Poison
^^^^^^

A poisoned word is a valid codeword with all seven check bits inverted. Its syndrome is
``1111111`` whatever the data, and because every data column has weight 3 and every check column
weight 1, no column equals it. The word decodes as uncorrectable. One further upset changes the
syndrome to ``1111111`` XOR one column, which has weight 4 or 6. An even-weight nonzero syndrome
matches no column either, so the word still decodes as uncorrectable, never as clean or as a
corrected single error. A column set with a weight-7 column would break this, which is why the
code uses only weight-3 data columns. Since the syndrome does not depend on the data, checking
the 39 single flips on any one word covers every word. Two further upsets give an odd-weight
syndrome that can match a column.

FIFO (lmf_fifo)
~~~~~~~~~~~~~~~

``lmf_fifo`` is a synchronous first-in first-out buffer with valid-ready handshakes on both sides.
It holds exactly ``DEPTH`` words. A word is pushed when ``s_valid`` and ``s_ready`` are both high
at a clock edge, and popped when ``m_valid`` and ``m_ready`` are.

=================  =========  ===============  ====================================================
Port               Direction  Width            Description
=================  =========  ===============  ====================================================
``clk``            input      1                clock
``rst_n``          input      1                synchronous reset, active low
``s_valid``        input      1                input word offered
``s_ready``        output     1                FIFO can take a word, registered
``s_data``         input      ``WIDTH``        input word
``m_valid``        output     1                output word present
``m_ready``        input      1                consumer takes the output word
``m_data``         output     ``WIDTH``        output word
``count``          output     ``COUNT_WIDTH``  words held, pushes minus pops since reset
=================  =========  ===============  ====================================================

=================  ==================  ===========================================================
Parameter          Default             Description
=================  ==================  ===========================================================
``WIDTH``          32                  word width
``DEPTH``          4                   capacity in words, any value from 1
``FLOP_MAX_BITS``  4096                largest ``WIDTH * DEPTH`` kept in registers
``COUNT_WIDTH``    clog2(DEPTH + 1)    width of ``count``, leave at the default
=================  ==================  ===========================================================

Behaviour:

- ``count`` changes by +1 on a push, -1 on a pop and not at all on both.
- ``s_ready`` is high exactly when ``count`` is below ``DEPTH``, and comes from a register. A full
  FIFO that is popped accepts again in the following cycle.
- In register form (``WIDTH * DEPTH <= FLOP_MAX_BITS``) ``m_valid`` is ``count != 0`` and a pushed
  word is visible at the output in the cycle after the push. ``m_data`` comes from a read
  multiplexer on the entries.
- In RAM form the entries are in ``lmf_ram_1r1w`` and ``m_data`` is its read register. A word
  pushed into an empty FIFO appears two cycles after the push. ``m_valid`` may be low for one
  cycle while ``count`` is nonzero.
- Both forms sustain one push and one pop per cycle when ``DEPTH`` is 2 or more. With ``DEPTH``
  of 1 the rate is one word every two cycles.
- While ``m_valid`` is high and ``m_ready`` low, ``m_valid`` and ``m_data`` hold.
- Reset empties the FIFO. From the first edge with ``rst_n`` low until the first edge after it
  rises, ``s_ready`` and ``m_valid`` are low and ``count`` is zero, so a word offered in the first
  cycle after reset is taken one cycle later.

Round-robin arbiter (lmf_rr_arb)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lmf_rr_arb`` grants one of ``N`` requesters, the first one at or above a priority position,
counting up and wrapping from ``N-1`` to 0. The position moves only when the caller marks the
grant as used.

=============  =========  =====  =============================================================
Port           Direction  Width  Description
=============  =========  =====  =============================================================
``clk``        input      1      clock
``rst_n``      input      1      synchronous reset, active low
``request``    input      ``N``  one bit per requester
``advance``    input      1      the current grant is used in this cycle
``grant``      output     ``N``  one-hot grant, zero when no request, combinational
=============  =========  =====  =============================================================

Behaviour:

- Reset sets the priority position to requester 0.
- When ``advance`` is high and ``grant`` is nonzero at an edge, the position moves to the
  requester just above the granted one. ``advance`` without a request has no effect.
- ``grant`` is always a subset of ``request``, and nonzero whenever ``request`` is.
- A request held high is used within ``N`` uses, counting its own.
- ``grant`` is not gated by ``rst_n``.

Skid buffer (lmf_skid)
~~~~~~~~~~~~~~~~~~~~~~

``lmf_skid`` cuts the timing of a valid-ready path in both directions. It holds up to two words
and registers ``s_ready``, ``m_valid`` and ``m_data``.

=============  =========  =========  ===============================
Port           Direction  Width      Description
=============  =========  =========  ===============================
``clk``        input      1          clock
``rst_n``      input      1          synchronous reset, active low
``s_valid``    input      1          input word offered
``s_ready``    output     1          buffer can take a word
``s_data``     input      ``WIDTH``  input word
``m_valid``    output     1          output word present
``m_ready``    input      1          consumer takes the output word
``m_data``     output     ``WIDTH``  output word
=============  =========  =========  ===============================

Behaviour:

- A word accepted at an edge is at the output after that edge, unless an older word is still
  waiting there. Words leave in order, one per cycle at full rate.
- The second entry fills only when the output is stalled, and ``s_ready`` goes low in the next
  cycle until that entry has moved to the output.
- ``s_ready`` does not depend on ``m_ready`` in the same cycle.
- ``m_valid`` and ``m_data`` hold while ``m_ready`` is low.
- Reset empties the buffer, with ``s_ready`` and ``m_valid`` low from the first edge in reset until
  the first edge after it.

Single-port RAM (lmf_ram_sp)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lmf_ram_sp`` is the only way to a single-port array.

==============  =========  ==============  =============================================
Port            Direction  Width           Description
==============  =========  ==============  =============================================
``clk``         input      1               clock
``en``          input      1               access in this cycle
``we``          input      1               the access is a write (with ``en``)
``addr``        input      ``ADDR_WIDTH``  word address, below ``DEPTH``
``wdata``       input      ``WIDTH``       write data
``rdata``       output     ``WIDTH``       read data, one cycle after the read
==============  =========  ==============  =============================================

``ADDR_WIDTH`` is a parameter that defaults to clog2(``DEPTH``) (1 for a depth of 1) and should be
left alone.

Behaviour:

- A read (``en`` high, ``we`` low) at an edge returns the word on ``rdata`` after that edge.
- ``rdata`` holds the last read word while ``en`` is low.
- After a write cycle ``rdata`` is undefined until the next read. The macro models return X,
  which Icarus shows and Verilator does not.
- An address at or above ``DEPTH`` is undefined.
- The wrapper has no reset and the contents are not initialized.

Dual-port RAM (lmf_ram_1r1w)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lmf_ram_1r1w`` has one read port and one write port on separate addresses, both on ``clk``.

==============  =========  ==============  =============================================
Port            Direction  Width           Description
==============  =========  ==============  =============================================
``clk``         input      1               clock
``re``          input      1               read in this cycle
``raddr``       input      ``ADDR_WIDTH``  read address, below ``DEPTH``
``rdata``       output     ``WIDTH``       read data, one cycle after the read
``we``          input      1               write in this cycle
``waddr``       input      ``ADDR_WIDTH``  write address, below ``DEPTH``
``wdata``       input      ``WIDTH``       write data
==============  =========  ==============  =============================================

Behaviour:

- A read at an edge returns the word on ``rdata`` after that edge. A write to another address in
  the same cycle does not affect it.
- A read of the address being written in the same cycle returns undefined data.
- ``rdata`` holds the last read word while ``re`` is low, including across writes.
- An address at or above ``DEPTH`` is undefined. There is no reset.

Mapping to flops and macros
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The flow takes no inferred memory above 4,096 bits, so both wrappers choose their implementation
at elaboration:

- Arrays of at most 4,096 bits (``DEPTH * WIDTH``) are a flop array.
- ``lmf_ram_sp`` with ``DEPTH`` 2048 and ``WIDTH`` 39 (a scratchpad bank lane) is exactly one
  ``fakeram7_2048x39``.
- Any other array is a grid of one macro kind, ``ceil(DEPTH / d)`` banks deep and
  ``ceil(WIDTH / w)`` slices wide for a d x w macro. The kind with the smallest total footprint
  wins, counting each macro as its LEF size plus the 2 um placement halo on each side, and the
  first kind in the list below on a tie. The high address bits select the bank, unused columns of
  the last slice are written as zero, and a registered bank index picks the read data.

Kinds for ``lmf_ram_sp``, in order: ``fakeram7_2048x39``, ``fakeram7_256x256``,
``fakeram7_64x256``, ``fakeram7_128x64``, ``fakeram7_256x32``, ``fakeram7_64x28``. Their pins are
``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in`` and ``rd_out``, all active high.

Kinds for ``lmf_ram_1r1w``, in order: ``fakeregfile_128x64``, ``fakeregfile_64x64``,
``fakeregfile_32x46``. Their pins are ``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``, ``wclk``,
``wen_in``, ``waddr_in``, ``wdata_in`` and ``wmask_in``. These macros have separate read and
write addresses, so they serve the 1R1W wrapper directly. Both clocks are tied to ``clk`` and
``wmask_in`` to all ones.

=========================  ==============================================
Shape (depth x width)      Implementation
=========================  ==============================================
sp 2048 x 39               1 ``fakeram7_2048x39``
sp 8192 x 39               4 ``fakeram7_2048x39`` (4 banks)
sp 256 x 39                2 ``fakeram7_128x64`` (2 banks)
sp 300 x 70                15 ``fakeram7_64x28`` (5 banks, 3 slices)
sp 512 x 624               6 ``fakeram7_256x256`` (2 banks, 3 slices)
1r1w 64 x 128              2 ``fakeregfile_64x64`` (2 slices)
1r1w 200 x 39              2 ``fakeregfile_128x64`` (2 banks)
1r1w 128 x 64              1 ``fakeregfile_128x64``
=========================  ==============================================

Simulation uses our behavioural models of these macros in ``rtl/common/macros/``, one file per
macro with the PDK module name and pins. Simulation file lists name them. Synthesis must not read
them and takes the macros as black boxes from their Liberty files.

Assertion checkers
~~~~~~~~~~~~~~~~~~

Each checker is bound to every instance of its module by the bind file next to it in
``dv/sva/`` (``lmf_fifo_bind.sv``, ``lmf_rr_arb_bind.sv``, ``lmf_skid_bind.sv``). All properties
are disabled in reset except the reset check.

==============  ==============================================================================
Checker         Properties
==============  ==============================================================================
lmf_fifo_chk    no push when full; ``m_valid`` only when ``count`` is nonzero; ``count`` equals
                pushes minus pops since reset and stays within ``DEPTH``; ``s_ready`` equals
                ``count != DEPTH``; ``m_valid`` rises the cycle after it is low with ``count``
                nonzero; ``m_valid`` and ``m_data`` hold while stalled; idle after a reset edge
lmf_rr_arb_chk  ``grant`` one-hot or zero; ``grant`` within ``request``; a grant whenever there
                is a request; a held request served within ``N`` uses
lmf_skid_chk    popped words match a shadow queue of pushed words (no loss, duplication or
                reordering); ``m_valid`` exactly when a word is held; no push into two held
                words; ``m_valid`` and ``m_data`` hold while stalled; idle after a reset edge
==============  ==============================================================================

Unit tests
~~~~~~~~~~

Each test runs with ``dv/scripts/run_test.sh`` under Verilator 5.052 and Icarus 13, with the
checkers on under Verilator. All pass in both.

==========  ======================================================================================
Test        Content
==========  ======================================================================================
res127      all values at widths 7 and 14; directed and 100,000 random words at widths 32, 33
            and 64; 2,000 random words at 448 bits, all against ``%`` in the testbench; recheck
            with matching residues and every single-bit upset
secded      encoder against a reference built from the column rule; 2,000 words with every single
            error; 200 words with all 741 double errors; 2,000 poisoned words alone and with each
            of the 39 further flips
fifo        register forms of depth 5 and 1, RAM form in flops and in macros (64 x 100); random
            backpressure, fill, drain, full-rate streaming, reset in mid-traffic and from full
rr_arb      N of 1, 3, 4 and 16 against a pointer model; sparse, dense, held and full request
            patterns; reset in mid-traffic
skid        random backpressure, stall, full-rate streaming, registered ``s_ready``, reset in
            mid-traffic and from full
ram         5 sp and 3 1r1w shapes (flops, the lane macro, tiled grids) against a reference
            array, with the chosen macro, bank and slice counts checked
word_fetch  ``lmf_word_fetch`` at 256 and 16 lanes, described with the words read ahead of a stream
==========  ======================================================================================

Arithmetic lane
---------------

The arithmetic lane is the shared datapath of the MAU and the NTT unit. It has four modules: a
pipelined Montgomery multiplier (``lmf_modmul_lane``), a modular adder and subtractor
(``lmf_modadd``, ``lmf_modsub``) and radix-2 and radix-4 butterflies (``lmf_bfly_r2``,
``lmf_bfly_r4``) built from them. Every word is a canonical residue modulo a prime q with
2^20 < q < 2^31, and every word travels with its residue modulo 127 (0 to 126). Each module
checks its own arithmetic and registers and reports a failure on ``out_err`` together with the
word it affects.

All modules run on ``clk`` with the synchronous active-low reset ``rst_n``. The pipelines run
free. A word entered with ``in_valid`` high leaves with ``out_valid`` high a fixed number of cycles
later, and there is no stall input. Reset clears the valid pipeline only, so words in flight
during reset are dropped and a word can be entered in the first cycle after ``rst_n`` returns
high. Data registers have no reset. ``out_err`` is low whenever ``out_valid`` is low, and the
other outputs are meaningful only while ``out_valid`` is high.

===================  =========================================  =====================================
Module               Latency (cycles, in to out)                Default
===================  =========================================  =====================================
``lmf_modmul_lane``  ``MUL_LATENCY``                            9
``lmf_modadd``       ``STAGES``                                 1 (``STAGES`` may be 1 or 2)
``lmf_modsub``       ``STAGES``                                 1 (``STAGES`` may be 1 or 2)
``lmf_bfly_r2``      ``INPUT_STAGES`` + 2 x ``ADD_STAGES`` + 9  11 (14 in the NTT unit, see below)
``lmf_bfly_r4``      1 + 2 x (2 x ``ADD_STAGES`` + 9)           27 (23 with ``ADD_STAGES`` = 1)
===================  =========================================  =====================================

Each latency is a localparam of its module (``MUL_LATENCY`` in the lane, ``LATENCY`` in the
others). Callers do not need it for flow control, because every module carries a ``META_WIDTH``
field (default 8) from ``in_meta`` to ``out_meta`` with the word.

Montgomery multiplier lane (lmf_modmul_lane)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lane computes ``out_p = in_a * in_b * 2^-32 mod q`` with R = 2^32. It forms T = a*b from four
16x16 partial products, m = (T mod 2^32) * qinv mod 2^32, U = (T + m*q) / 2^32, and subtracts q
once when U >= q. ``in_a`` may be any 32-bit value (base conversion feeds residues of other primes),
``in_b`` must be below q, and the result is in [0, q). A twiddle or constant in Montgomery form
(c * 2^32 mod q) as ``in_b`` therefore gives the plain product a * c mod q.

==================  =========  ==============  =============================================
Port                Direction  Width           Description
==================  =========  ==============  =============================================
``clk``             input      1               clock
``rst_n``           input      1               synchronous reset, active low
``in_valid``        input      1               word entered this cycle
``in_a``            input      32              multiplicand, any value
``in_a_res``        input      7               ``in_a`` mod 127
``in_b``            input      32              multiplier, below q
``in_b_res``        input      7               ``in_b`` mod 127
``in_q``            input      32              odd prime, 2^20 < q < 2^31
``in_qinv``         input      32              -q^-1 mod 2^32
``in_meta``         input      ``META_WIDTH``  carried to ``out_meta`` unchanged
``out_valid``       output     1               ``in_valid`` delayed by 9 cycles
``out_p``           output     32              a*b*2^-32 mod q
``out_p_res``       output     7               ``out_p`` mod 127, formed from ``out_p``
``out_meta``        output     ``META_WIDTH``  ``in_meta`` delayed by 9 cycles
``out_err``         output     1               a check failed for this word
==================  =========  ==============  =============================================

The checks are these, and any one of them asserts ``out_err`` for the word:

* Operand residues. In the input registers, where the operands are consumed, the residues of a
  and b are recomputed and compared with ``in_a_res`` and ``in_b_res``. This is the only check
  that sees an upset operand when the other operand is a multiple of 127 (a = 1000, b = 127).
* Reduction identity. res(a)*res(b) + res(m)*res(q) = 16*res(U) (mod 127), because
  2^32 mod 127 = 16. res(a) and res(b) are the carried residues, and res(m) is taken from the
  m register that feeds m*q.
* Low half. The low 32 bits of T + m*q must be zero. This catches an upset in the quotient
  multiply, which the residue identity alone lets through.
* Result residue. The residue of the registered result must equal the residue predicted from
  res(U) and the correction select.
* Range. The registered result must be below q. The comparator is separate from the correction
  select, so a select that leaves U = q + 5 uncorrected (with a matching residue) is caught.
* Modulus. The residue of ``in_q`` is formed at the port, ahead of the first q register, and
  compared with the residue of the last q register.
* Meta and valid. A parity bit formed from ``in_meta`` is compared with ``out_meta`` after the
  output register, and the valid pipeline is kept twice. ``out_valid`` is the OR of the two
  copies and a disagreement asserts ``out_err``, so a lost word comes out flagged instead of
  vanishing.

An ``in_qinv`` that does not belong to ``in_q`` never gives a wrong word without ``out_err``: the
low half of T + m*q is zero only when m is the correct quotient. ``in_q`` itself is trusted at
the port. A wrong carried residue on ``in_a`` or ``in_b`` asserts ``out_err``, even when the
arithmetic is fine. ``in_b`` at or above q is outside the contract. The result is then
undefined, and ``out_err`` is asserted only if the result lands at or above q.

The pipeline has nine register stages, sized for 2.5 ns at the ASAP7 slow corner with about
1.5 ns per 16x16 multiply and 1.1 ns per 32-bit add.

=====  ====================================  ===============================================
Stage  Registers                             Logic into the next stage
=====  ====================================  ===============================================
1      a, b and residues, q, res(q), qinv    four 16x16 products, operand residue check
2      partial products of a*b, res(a*b)     T = a*b
3      T                                     three 16x16 products for the low half of m
4      partial products of m                 m, two 16x16 products of q and the low half of m
5      m, low-half products of m*q           two 16x16 products of q and the high half of m,
                                             T plus the low-half products, res(m)*res(q)
6      high-half products, partial sum       partial sum plus the high-half products, low half
                                             check
7      U                                     U - q and select, residue identity, prediction
8      result, predicted residue             result residue, range and modulus checks
9      ``out_p``, ``out_p_res``, error       meta parity and valid copies (to ``out_err``)
=====  ====================================  ===============================================

The residue tree on ``in_q`` sits in front of stage 1, so ``in_q`` must come straight from a
register.

Modular adder and subtractor (lmf_modadd, lmf_modsub)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lmf_modadd`` returns ``(a + b) mod q`` and ``lmf_modsub`` returns ``(a - b) mod q``, both for
a, b below q. The adder forms a + b and a + b - q side by side and selects by the sign of the
second. The subtractor forms a - b and a - b + q and selects by the borrow of the first. The
select is the correction bit.

==================  =========  ==============  =============================================
Port                Direction  Width           Description
==================  =========  ==============  =============================================
``clk``             input      1               clock
``rst_n``           input      1               synchronous reset, active low
``in_valid``        input      1               word entered this cycle
``in_a``            input      32              first operand, below q
``in_a_res``        input      7               ``in_a`` mod 127
``in_b``            input      32              second operand, below q
``in_b_res``        input      7               ``in_b`` mod 127
``in_q``            input      32              odd prime, 2^20 < q < 2^31
``in_meta``         input      ``META_WIDTH``  carried to ``out_meta`` unchanged
``out_valid``       output     1               ``in_valid`` delayed by ``STAGES`` cycles
``out_result``      output     32              (a + b) mod q or (a - b) mod q
``out_result_res``  output     7               ``out_result`` mod 127, formed from the result
``out_meta``        output     ``META_WIDTH``  ``in_meta`` delayed by ``STAGES`` cycles
``out_err``         output     1               a check failed for this word
==================  =========  ==============  =============================================

The residue of the result is predicted from the carried residues and the correction bit
(res(a) + res(b) - c*res(q) for the adder, res(a) - res(b) + c*res(q) for the subtractor) and
compared with the residue of the result itself. The result must also be below q, by a comparator
separate from the correction bit. Without that comparator an upset correction bit that leaves
a + b = q + 5 uncorrected would pass, because q + 5 and the prediction have the same residue.
Meta parity and the two valid copies are checked as in the multiplier lane.

With ``STAGES`` = 1 the inputs feed the adders directly and the only register is the output
register, so the inputs must come from registers. That cycle holds an add, the select, a residue
tree and a compare, about 2.3 ns by the budget above. ``STAGES`` = 2 registers the result and the
predicted residue after the select and moves the checks into the second cycle. In the adder the
middle modulus register also keeps the residue of ``in_q``, and the second cycle checks the one
against the other. The middle modulus feeds only the range check, so an upset in it would otherwise
go unseen whenever it raises q.

Radix-2 butterfly (lmf_bfly_r2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``in_mode`` selects the butterfly for each word. Twiddles are given in Montgomery form
(``in_w`` = w * 2^32 mod q), so the products are exact.

==============  ===========================  ===========================
``in_mode``     ``out_x``                    ``out_y``
==============  ===========================  ===========================
0 (forward)     (a + b*w) mod q              (a - b*w) mod q
1 (inverse)     (a + b) mod q                ((a - b) * w) mod q
==============  ===========================  ===========================

The forward mode is the Cooley-Tukey butterfly and the inverse mode the Gentleman-Sande
butterfly. An inverse with w^-1 applied to a forward output returns (2a, 2b).

==================  =========  ==============  =============================================
Port                Direction  Width           Description
==================  =========  ==============  =============================================
``clk``             input      1               clock
``rst_n``           input      1               synchronous reset, active low
``in_valid``        input      1               word pair entered this cycle
``in_mode``         input      1               0 forward, 1 inverse
``in_a``            input      32              first word, below q
``in_a_res``        input      7               ``in_a`` mod 127
``in_b``            input      32              second word, below q
``in_b_res``        input      7               ``in_b`` mod 127
``in_w``            input      32              twiddle in Montgomery form, below q
``in_w_res``        input      7               ``in_w`` mod 127
``in_q``            input      32              odd prime, 2^20 < q < 2^31
``in_qinv``         input      32              -q^-1 mod 2^32
``in_meta``         input      ``META_WIDTH``  carried to ``out_meta`` unchanged
``out_valid``       output     1               ``in_valid`` delayed by the latency
``out_x``           output     32              X
``out_x_res``       output     7               ``out_x`` mod 127
``out_y``           output     32              Y
``out_y_res``       output     7               ``out_y`` mod 127
``out_meta``        output     ``META_WIDTH``  ``in_meta`` delayed by the latency
``out_err``         output     1               OR of every check inside, for this pair
==================  =========  ==============  =============================================

The butterfly is an adder and subtractor layer, a multiplier lane and a second adder and
subtractor layer. In the forward mode the first layer passes a and b through as a + 0 and b - 0,
and in the inverse mode the second layer passes its words through the same way. Every word
therefore goes through a checked unit in every stage, and a is delayed to meet the product in
those units. The mode, q, qinv, the twiddle and the delayed word ride in the meta fields of the
inner units, whose parity covers them. The butterfly has no registers of its own. With
``ADD_STAGES`` = 1 the inputs go straight into the first adders, so they must come from
registers. ``INPUT_STAGES`` = 1 adds a register on every input, and the NTT unit uses it with
``ADD_STAGES`` = 2 (latency 14) because its ``in_q`` and ``in_mode`` arrive through selection logic.

Radix-4 butterfly (lmf_bfly_r4)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lmf_bfly_r4`` is two layers of two radix-2 butterflies. It takes x0 to x3 and twiddles t0, t1,
t2 (all with residues, twiddles in Montgomery form) and returns z0 to z3. The pairing depends on
the mode:

===========  ===================================  ===================================
Mode         Layer 1 (results y)                  Layer 2 (results z)
===========  ===================================  ===================================
forward      (x0, x2) and (x1, x3) with t0        (y0, y1) with t1, (y2, y3) with t2
inverse      (x0, x1) with t1, (x2, x3) with t2   (y0, y2) and (y1, y3) with t0
===========  ===================================  ===================================

Each pair (u, v) gives (X, Y) in that order. For example the forward z0 is X and z1 is Y of the
pair (y0, y1), and the inverse z2 is Y of the pair (y0, y2). An inverse with t0^-1, t1^-1 and
t2^-1 applied to a forward output returns 4 x.

==================================  =========  ==============  ===============================
Port                                Direction  Width           Description
==================================  =========  ==============  ===============================
``clk``, ``rst_n``                  input      1               clock and reset
``in_valid``                        input      1               four words entered this cycle
``in_mode``                         input      1               0 forward, 1 inverse
``in_x0`` .. ``in_x3``              input      32              words, below q
``in_x0_res`` .. ``in_x3_res``      input      7               their residues
``in_t0`` .. ``in_t2``              input      32              twiddles in Montgomery form
``in_t0_res`` .. ``in_t2_res``      input      7               their residues
``in_q``                            input      32              odd prime, 2^20 < q < 2^31
``in_qinv``                         input      32              -q^-1 mod 2^32
``in_meta``                         input      ``META_WIDTH``  carried to ``out_meta``
``out_valid``                       output     1               ``in_valid`` delayed
``out_z0`` .. ``out_z3``            output     32              results
``out_z0_res`` .. ``out_z3_res``    output     7               their residues
``out_meta``                        output     ``META_WIDTH``  ``in_meta`` delayed
``out_err``                         output     1               OR of every check inside
==================================  =========  ==============  ===============================

Coverage of the checks
~~~~~~~~~~~~~~~~~~~~~~

Every register bit of the four modules is covered by a check of the same module, with one
exception: the output registers of a word and its residue. An upset there leaves a word whose
residue no longer matches, which the next consumer catches (the operand check of the next lane,
the prediction of the next adder, or the scratchpad write port). A single-bit upset can never
keep the residue, because 2^k is never a multiple of 127.

Upsets in test
~~~~~~~~~~~~~~

The four modules have no test ports. Unit tests flip their registers by hierarchical name from
the testbench, as described under Upsets in the top-level verification note, so the shipped and
the tested RTL are the same.

Banked scratchpad
-----------------

The scratchpad (``lmf_spm_top``) holds every limb operand. Each of the ``LANES`` lanes has four
single-port banks of ``PAGES`` words of 39 bits (32 data bits and 7 Hsiao check bits), so a full-size
bank slice is one ``fakeram7_2048x39`` macro. Row j of any limb sits in bank j mod 4 of its page,
and a request names a bank and a page. Each bank serves one row per cycle, read or write, to one of
the 13 request ports or to the scrubber.

The ports are those of the unit boundaries note: ``SPM_PORTS`` request ports as flat vectors,
``perm_wr_lane_page``, ``spm_init_done``, ``spm_evt_corrected``, ``scrub_err_valid`` and
``scrub_err_page``. No port is added.

Structure
~~~~~~~~~

We split the scratchpad into four kinds of module.

.. list-table::
   :header-rows: 1

   * - module
     - count at full size
     - contents
   * - ``lmf_spm_arb``
     - 4
     - round-robin arbiter of one bank (``lmf_rr_arb``) with the scrubber below it
   * - ``lmf_spm_scrub``
     - 1
     - init sequence, patrol walk, starvation count, uncorrectable report
   * - ``lmf_spm_lane``
     - 256
     - four slices, the write source select, the read port select and the scrub buffer of one lane
   * - ``lmf_spm_slice``
     - 1,024
     - request register, write-port residue check, encoder, ``lmf_ram_sp``, decoder and residue of
       one lane of one bank

Every slice registers its bank's granted request in the accepting cycle. The RAM is accessed in
the next cycle, so accesses to a bank happen in the order in which they were accepted.

The lanes are served in groups of 16, or as one group below 16 lanes. Each group forms its own grant
of every bank from its own copy of that bank arbiter's ring pointer and the same requests, and keeps
its own copies of the scrubber's address, bank, init and capture registers and of the last read
pipeline stage, so a control net of a bank reaches at most 16 lanes. A pointer copy takes the
arbiter's new pointer at every port grant, so the groups grant exactly as the arbiter does, and an
upset in a copy lasts only until the next grant of its bank. The arbiters drive ``spm_req_ready``
and the scrubber's grant. The scrubber copies are loaded from its next-state values, so they equal
its registers in every cycle. The copies carry the ``keep`` attribute, which the synthesis flow
honors (see the synthesis note).

Pipeline
~~~~~~~~

Cycle A is the cycle in which a request is accepted (``spm_req_valid`` and ``spm_req_ready`` both
high).

.. list-table::
   :header-rows: 1

   * - cycle
     - read
     - write
   * - A
     - arbitration, ``spm_req_ready``, request registered in every slice of the bank
     - same
   * - A+1
     - RAM read
     - residue recheck of each lane, encode, RAM write
   * - A+2
     - decode, correction and residue of the corrected word, registered
     - ``spm_wr_err`` of the port
   * - A+3
     - ``spm_rsp_valid`` and ``spm_rsp_rdata`` of the port
     -

So ``SPM_RD_LATENCY`` is 3 and ``SPM_WR_LATENCY`` is 2, as in the shared include, and we propose no
change. The RTL is built for these two values, so a change of the include needs a change of the
pipeline.

We timed the slice alone at the ASAP7 slow corner with ``make synth-unit`` (2.5 ns clock, 50 ps
uncertainty, 500 ps input and output budgets). The macro's 218 ps clock-to-output, the decoder and the
residue generator reach the read data register at 1.52 ns, which leaves 0.92 ns. The residue
recheck reaches the slice's mismatch output at 1.24 ns, leaving 1.2 ns for the OR over the lanes of
a bank. A 16-lane, 2,048-page ``lmf_spm_top`` synthesized the same way has 0.51 ns of slack, on the path from a port's
``spm_req_bank`` through arbitration to ``spm_req_ready``. These are pre-layout figures. The
full-size unit is timed by ``make synth`` (see the synthesis note).

Arbitration
~~~~~~~~~~~

Each bank has its own arbiter. A port requests bank b when ``spm_req_valid`` is high and
``spm_req_bank`` is b. The ports are served round robin, and the pointer moves past a port only when
that port is granted. The scrubber is served only in a cycle in which no port requests its bank,
unless it has been refused 255 cycles in a row, in which case it takes the bank in the next cycle
and no port of that bank is granted.

``spm_req_ready`` is combinational in the request cycle. It depends on the valid and bank of every
port and on registered state, never on a port's own ready.

.. list-table::
   :header-rows: 1

   * - bound
     - value
   * - grants per bank per cycle
     - at most one, port or scrubber
   * - consecutive refused cycles of a held port request
     - at most 13 (12 other ports and one scrubber cycle)
   * - cycles from a scrubber request to its grant
     - at most 256

A requester must keep ``spm_req_valid`` high and its payload stable until ``spm_req_ready``, and
must only ask when it has room for the read data. ``spm_req_write`` must equal the port's role
(high on the ``_WR`` ports). Only the low ``log2(PAGES)`` page bits are used, and a requester must not
name a page at or above ``PAGES``. The permutation write port's ``spm_req_page`` is ignored.

Reads
~~~~~

Read data comes back exactly ``SPM_RD_LATENCY`` cycles after acceptance, with ``spm_rsp_valid`` high
for that one cycle. Each lane carries the corrected data in bits 31 to 0, the residue modulo 127 of
the corrected data in bits 38 to 32, and the poison bit in bit 39. The poison bit is set for an
uncorrectable word, whose data is then meaningless. Its residue is that of the data with bit 0
inverted, which never matches the data (see Constants and poison). In a cycle without a response
the port's read data is zero, except in the first cycle of a reset.

``spm_evt_corrected`` is high one cycle after read data leaves the bank, in each cycle in which at
least one word was corrected, whatever the number of words. Reads by the scrubber count.

Writes
~~~~~~

A write request writes the lanes whose ``spm_req_wen`` bit is set and leaves the others as they
are. The permutation write port (``SPM_P_PERM_WR``) writes lane c at page
``perm_wr_lane_page[c]`` within the requested bank, and lanes may name the same page or different
pages.

Every enabled lane has its carried residue rechecked against its data just before encoding. A
lane fails when its poison bit is clear and the residue does not match, or when its poison bit is
set and the residue matches. If any lane fails, ``spm_wr_err`` of the port is high for one cycle,
``SPM_WR_LATENCY`` cycles after acceptance. The write is still done, and the operation must report
``ST_RESIDUE``. The check covers the unit's output registers, the wiring to the bank and the request
register.

An enabled lane with its poison bit set is stored as poison, that is the codeword of its data with
all seven check bits inverted, whether it fails the check or not. A later read of it returns the
poison bit set, and so does a read after one more upset of the stored word. Only a new write of the
word stores good data there.

The second failing case catches an upset that sets the poison bit of a good word after the unit's
last check (the MAU result queue, the NTT output assembly). Such a word still matches its residue,
while a poisoned word read from the scratchpad does not. A unit that computes on a poisoned source
forms a residue that matches its result, so real poison can fail the check too. That unit has
recorded ``ST_UNCORR`` at its own poison point, which ranks above ``ST_RESIDUE``, so the context is
faulted as before and the word is stored as poison.

Init
~~~~

After reset the scrubber writes zero with valid check bits (an all-zero codeword) to every word,
one page per cycle in all banks and lanes at once, from page 0 in the first cycle with ``rst_n``
high. ``spm_init_done`` rises exactly ``PAGES`` cycles after that first cycle and stays high until
the next reset. No port gets ``spm_req_ready`` before it, so a request made in the first cycle
after reset waits ``PAGES`` cycles. After init every word reads as zero with no poison.

Scrubber
~~~~~~~~

The patrol walks the rows in order, bank 0 to 3 of page 0, then of page 1, and so on, and starts
again at page 0 after the last page. For each row it does the following:

- It reads the row (all lanes of one bank) as the lowest requester of that bank.
- When the data returns, it keeps every lane that was corrected or uncorrectable in a one-row
  buffer. If there is none, it moves to the next row.
- Otherwise it writes those lanes back, the corrected ones with their corrected data and the
  uncorrectable ones as poison, and then moves to the next row.

A lane of the write-back is dropped if a port wrote that word (same bank, page and lane) after the
patrol read was accepted, because the port's data is newer. It is also dropped if it fails its own
residue recheck, which leaves the stored word as it was read.

If the row had an uncorrectable word, ``scrub_err_valid`` is high for one cycle with the page in
``scrub_err_page``, ``SPM_RD_LATENCY`` + 1 cycles after the patrol read was accepted. Note that a
stored poison word is reported on every pass, because it cannot be told from a new double error.
Charging the page to its owner, or only counting it, is left to the memory manager and the
reliability unit.

When no port uses the scratchpad a row takes four cycles (five with a write-back), so at full size a
pass takes about 33,000 cycles. On banks that are busy in every cycle the starvation limit still
moves the patrol on by one row in about 520 cycles.

Reset
~~~~~

``rst_n`` is synchronous. While it is low ``spm_req_ready``, ``spm_rsp_valid``, ``spm_wr_err``,
``spm_evt_corrected``, ``scrub_err_valid`` and ``spm_init_done`` are low, from the first cycle of
the reset on. A reset does the following:

- Reads in flight get no response, and write check results in flight are not reported.
- The contents are lost, writes accepted before the reset included, because init zeroes every
  word again. A reset during init restarts it.
- The arbiters' pointers, the patrol position and the starvation count return to zero.

Requests on one bank or one address
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The outcome of every meeting of requests is fixed, as follows:

- Two or more ports on one bank in one cycle: exactly one is granted, chosen by the round-robin
  pointer, and the others see ``spm_req_ready`` low and keep their requests.
- Ports on different banks in one cycle: all are granted, including the same page in different
  banks, which are different rows.
- A read and a write of the same row are never accepted in the same cycle. A read accepted after
  a write returns the written data, and a read accepted before it returns the old data.
- Two lanes of one permutation write naming the same page: each writes its own word, since every
  lane has its own RAM.
- A port write and a pending scrubber write-back of the same word: the port data is kept and the
  write-back of that word is dropped, whichever of the two is granted first after the patrol read.
- A port write of another word in the row being scrubbed: the write-back of the scrubbed words
  goes ahead.

Verification
~~~~~~~~~~~~

Two unit tests run against a scoreboard memory model in the testbench, in Verilator and Icarus,
with the bound checkers (``lmf_spm_top_chk``, ``lmf_spm_arb_chk``, ``lmf_spm_scrub_chk`` and
``lmf_rr_arb_chk``) under Verilator.

.. list-table::
   :header-rows: 1

   * - test
     - configuration
     - Verilator
     - Icarus
   * - ``spm``
     - 8 lanes, 64 pages (RAMs in flops)
     - pass, 27,000 reads and 22,500 writes checked
     - pass, 9,100 reads and 7,400 writes checked, 29 s
   * - ``spm_macro``
     - 2 lanes, 2,048 pages (macro models)
     - pass, 37,600 reads checked
     - pass, 22,600 reads checked, 12 s

The tests cover random traffic on all 13 ports with heavy bank conflicts, read data, residue and
latency, write-check failures, poison written and read back, per-lane pages, the fairness bound,
the scrubber starvation bound, init zeroing of every word, single upsets (corrected data and
``spm_evt_corrected``) and double upsets (poison, ``scrub_err_valid`` and page), patrol write-back,
write-backs racing a port write at 1 to 6 cycles after the patrol read, and resets in mid-traffic and
during init with requests waiting in the first cycle after reset. The testbench injects an upset by
flipping bits of one word in a slice RAM, and tracks it until that word is written again.

The following are not covered:

- the drop of a scrubber write-back that fails its residue recheck, because no test can upset the
  scrub buffer;
- timing of the full 256-lane configuration after layout.

Data DMA
--------

The data DMA (``lmf_dma_top``) moves limbs between host memory and the scratchpad on the 512-bit
data master, and carries the ring traffic of the context manager on the same master. A LOAD or
STORE is cut into chunks of 1 KB of limb data. Each chunk has its own row buffer, and each burst
in flight has its own AXI ID, so read data may come back in any order and every error response
is charged to the operation that owns the burst. Rows go to and from the scratchpad whole, with
SECDED on the buffers and residues formed or checked at the scratchpad side.

The unit ports are those of the unit boundaries note (issue and completion, translation port
``XLT_P_DMA``, scratchpad ports ``SPM_P_DMA_RD`` and ``SPM_P_DMA_WR``, ring port, kill) and the
``m_axi_data_*`` master of the interface specification. Two outputs are added.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``dma_idle``
     - out
     - 1
     - registered, no operation or ring request is held, no burst is in flight and no write burst
       is open; it feeds ``STATUS.IDLE``
   * - ``ctx_bursts``
     - out
     - ``CTXS``
     - bit c is high while context c has an operation not yet completed, a data burst on the bus, or
       a ring request or response in the ring port

Chunks
~~~~~~

A chunk is 256 consecutive words of one limb, that is 16 beats. Limb i of a run starts at
``ADDR + i * STRIDE`` and chunk k of the limb covers host bytes ``1024 k`` to ``1024 k + 1023``
from there. The degrees run from 1,024 to 65,536 words, so a limb is always 4 to 256 whole
chunks.

We keep the burst at 16 beats for every lane count and let the number of rows in a chunk change
instead.

.. list-table::
   :header-rows: 1

   * - ``LANES``
     - rows per chunk
     - beats per row
     - pages touched per chunk
   * - 256
     - 1
     - 16
     - 1
   * - 128
     - 2
     - 8
     - 1
   * - 64
     - 4
     - 4
     - 1
   * - 32
     - 8
     - 2
     - 2
   * - 16
     - 16
     - 1
     - 4

The bus side is therefore the same at every size, and a layout run at reduced lanes sees the full
burst pattern.

``ADDR`` and ``STRIDE`` only need to be multiples of 64, so a chunk can reach a 4 KB boundary part
way. Such a chunk is sent as two bursts on the same ID, the first up to the boundary and the
second from it. The two bursts of one ID return in order, so the beat position in the chunk is
simply counted per ID. With 1 KB aligned addresses every chunk is one burst.

Operations
~~~~~~~~~~

The unit holds up to four operations. ``iss_ready`` is registered and is high while an entry is
free. Accepted operations are planned strictly in issue order. The planner walks the oldest one
limb by limb and chunk by chunk, at most one chunk per cycle, and only moves to the next operation
once every chunk of the current one has been handed out. Chunks of several operations can still
be in flight together, and operations complete in whatever order their chunks finish.

The planner asks the translation port for the page-list blocks of the operand (``OPND_DST`` for a
LOAD, ``OPND_SRC0`` for a STORE) in the order it will use them, up to four blocks ahead, so
translation latency is hidden behind the bursts. A block holds 32 rows, which is 32 chunks at
full size and 2 chunks at 16 lanes.

A LOAD chunk takes a row buffer and an ID and goes out as a read burst. Its beats are encoded
into the buffer as they arrive. When the last beat is in, the chunk joins the drain queue. The
drain reads the buffer beat by beat, decodes each word, forms its residue modulo 127 from the
decoded value and writes each row with all lane enables set. The chunk is finished when the
write-port check of its last row has come back (``SPM_WR_LATENCY`` after the row was taken).

A STORE chunk takes a row buffer first. Its rows are read from the scratchpad and encoded into the
buffer, and every word is checked against its carried residue and its poison bit on the way. Only
when the whole chunk is in the buffer and clean does it take an ID and go out as a write burst.
The chunk is finished with its last write response.

Completion status, highest first:

.. list-table::
   :header-rows: 1

   * - status
     - cause
   * - ``ST_ABORTED``
     - the operation's context was killed while the operation was held
   * - ``ST_BUSERR``
     - a read beat or write response of one of its bursts carried SLVERR or DECERR
   * - ``ST_UNCORR``
     - a STORE source word was poisoned, or the translation answered with ``xlt_rsp_err``
   * - ``ST_RESIDUE``
     - a STORE source word failed its residue check, a row buffer word decoded as uncorrectable,
       or ``spm_wr_err`` came back for one of its rows
   * - ``ST_CLEAN``
     - none of the above

Any of these events stops the operation. No further chunk of it is planned, load data that
arrives for it afterwards is not written, and its staged store chunks that have no ID yet are
dropped. Bursts already on the bus drain normally, and the operation completes once every chunk
it started has finished. EXOKAY is treated as OKAY.

Burst and ID allocation
~~~~~~~~~~~~~~~~~~~~~~~

IDs 0 to 31 carry data bursts and IDs 32 and up carry ring bursts, so ring traffic never takes a
data ID (see Ring port).

- A data ID is taken when its chunk is handed to the address channel and freed by the handshake
  of the chunk's last read beat, or by its last write response. The lowest free ID is used.
- A credit counter keeps the data bursts in flight at 32 or fewer. A chunk that needs two bursts
  needs two credits, so the ID count and the burst count can differ by the split chunks.
- Row buffers are separate from IDs. A LOAD chunk keeps its buffer until the drain has read it,
  and a STORE chunk keeps its buffer from staging until its last beat has been read for the write
  channel. We have 36 buffers, so all 32 IDs stay busy while a few landed chunks wait for the
  scratchpad.
- When a staged store chunk and the planner both want an ID in one cycle, the store chunk gets it.
- The read address channel serves the second burst of a split chunk first, then ring reads, then
  new load chunks. The write address channel serves ring records ahead of store bursts.

Tags
~~~~

Every data ID has an entry with the row buffer, the owning operation, the beat position, the
number of bursts still open and an error flag. Every row buffer of a load has a tag with the
owning operation and the pages and first bank of its rows. The context of a burst is the context
of its operation, whose table entry stays allocated until the last burst of the operation has
drained, even when the operation has completed under a kill. Late beats therefore always find their
operation and its discard mark.

A ring ID names its context and kind by itself, so ring bursts need no table.

Row buffers
~~~~~~~~~~~

The buffers are one ``lmf_ram_1r1w`` of 576 beats (36 chunks of 16 beats) by 624 bits, that is 16
words of 39 bits. At full size it maps to 50 ``fakeregfile_128x64`` macros.

- The write port is shared by arriving read beats and store staging. Read beats go first, so
  ``rready`` is high from the first cycle after reset, ``bready`` from the second, and a beat is
  written on the cycle after it is accepted. Staging waits instead, and scratchpad rows that return meanwhile are
  held in a landing queue (see below).
- The read port is shared by the drain and the write data channel, which take turns when both ask.
- Single errors are corrected on the way out and not counted. A double error in a load stops
  the load before the row that holds the word is written, and the load completes ``ST_RESIDUE``,
  so it is reissued and refetched. A double error in a store beat is sent as zero and the store
  completes ``ST_RESIDUE``, so the reissue writes the whole run again.

The drain assembles rows in two registers of ``LANES`` words, so one row is offered to the
scratchpad while the next is read out of the buffer. At 256 lanes these are 20,480 flops, and the
store staging register adds 10,240.

Landing queue
~~~~~~~~~~~~~

The landing queue (``lmf_dma_land``) is a FIFO in flops at every lane count, and a landed row
reaches the staging register on the next cycle. Its depth is what the store path can have committed
at once:

- At 16 lanes a row is one beat, and up to the scratchpad read latency plus one rows can be in flight
  or landed while staging writes, so the queue holds that many.
- From 32 lanes up a row takes several beats to stage, and a row is asked for only when none is in
  flight or landed, so the queue holds one row (10,240 flops at 256 lanes). The next row is asked
  for as soon as the landed one moves into staging, and it returns within the beats that staging
  still has to write, so staging does not wait for it.

Data and residue bits need no code of their own in the queue. An upset in them fails the residue
check when the beat is encoded into the row buffer, and the store completes ``ST_RESIDUE`` and is
reissued. A poisoned word carries a residue one off its data, so an upset that clears its poison
bit also fails that check and the store is reissued, never completed as good data.

Ordering
~~~~~~~~

- Operations are planned in issue order and their chunks in limb and address order.
- Read data of different IDs may arrive in any order and interleaved. Load rows are written in the
  order their chunks complete, which is not address order.
- Write bursts leave in address-channel order, and the write data channel sends their beats in
  the same order. Write data may be offered before its address is accepted.
- Ring responses go out in arrival order. A read beat uses the response port in the cycle after
  it is accepted. A record's write response waits while read beats use the port, and waiting
  record responses go out lowest context first.

Ring port
~~~~~~~~~

Every ring burst has an ID of its own context and kind, so a burst that memory holds delays no
other context's fetches or records.

.. list-table::
   :header-rows: 1

   * - traffic of context c
     - AXI ID
   * - descriptor fetch
     - read ID ``32 + c``
   * - parameter block fetch
     - read ID ``48 + c``
   * - completion record
     - write ID ``32 + c``

The context manager never has two requests of one kind outstanding for a context. A descriptor fetch
waits for the last beat of the previous one, a parameter fetch for the previous block, and a record
for the response of the previous record. A context that is killed starts no new fetch until its
fault record has been answered, and no new record other than an OK record already due at the kill,
which is written first. The fault record waits for that record's response and for the context's
bursts. An ID therefore carries at most one burst, and the port keeps one busy bit per ID.

The port takes one request at a time into a holding register. ``ring_req_ready`` is high whenever
the register is empty, whatever other ring bursts are on the bus. A read of 1 to 16 beats becomes
one burst, and each returned beat is passed on as one ``ring_rsp_valid`` pulse with the context and
kind taken from its ID, ``ring_rsp_last`` on the last beat and ``ring_rsp_err`` for SLVERR or DECERR.
A record becomes a one-beat write burst. Its write response sets a bit of its context and is passed
on as one pulse with ``ring_rsp_last`` set. A record's data waits in its own register, so only one
record can be between its address and its data beat. A request in the holding register waits only
for its address channel, and a record also for the record data register.

The port has 32 read busy bits, 16 write busy bits and 32 bits of waiting record responses with
their error flags, that is 80 flops beside the holding register.

Kill
~~~~

While ``kill_valid`` is high, every held operation of ``kill_ctx`` is marked killed, and an
operation of that context accepted during the kill is marked at once.

- The planner stops a killed operation at the next chunk boundary.
- Read data for its chunks is counted but written nowhere.
- Its staged store chunks are dropped before they take an ID. A store burst whose address has
  already been queued is sent with all its beats, because a write burst cannot be cut short.
- Rows already offered to the scratchpad stay offered until taken. No row is offered for a killed
  operation after that.

The operation table counts, per operation, the chunks it has started and not finished and, among
them, the chunks that hold an ID. A killed operation completes ``ST_ABORTED`` as soon as every chunk
it has left holds an ID, that is once nothing of it is left in the planner, the staging, the row
drain or the scratchpad port. One the planner has already taken must also have been ended by the
planner, because its translation requests carry the window tag. One the planner has not reached
completes at once, and when the planner reaches it later it starts no translation walk.

The entry of a killed operation is freed in the cycle after its completion, once the planner has
ended it, even with bursts still on the bus. Four killed loads whose reads memory holds therefore
never keep the table full. The bursts left behind are tracked by the ID table alone:

- In the cycle after the kill, the ID table marks every burst of the killed operation dead. It
  keeps each burst's context, so dead bursts stay in ``ctx_bursts`` until they drain.
- The entry is freed no earlier than the cycle after that, and a new operation takes it no earlier
  than the cycle after the free. A beat looked up in the ID table before the burst was marked dead
  pops while the entry still belongs to the killed operation.
- Read data of a dead burst is dropped before the row buffer and never reaches the scratchpad. Its
  buffer is freed at the burst's last beat.
- The last beat, write response and error response of a dead burst change nothing in the operation
  table, so an operation that reuses the entry never counts a dead burst's end or takes its error.
- Write beats still owed for a dead store burst are sent with their buffered data and all strobes,
  because the specification requires full strobes. An uncorrectable word found in such a beat is
  sent as zero and raises no status.

A burst still holds its AXI ID until it drains. A held read therefore keeps one of the 32 data IDs
and one credit, and other operations continue on the rest.

``kill_ack`` is formed in a register from two conditions: every operation of ``kill_ctx`` has
completed and no ring request of it waits for its address handshake. Bursts on the bus are not
waited for. The ring port frees nothing at a kill. A ring read of the context held by memory keeps
its ID and its bit in ``ctx_bursts`` until its last beat, whose data the context manager drops, and
a record in flight at the kill still passes its write response on. They are shown in ``ctx_bursts`` until they drain, write responses included, and the
context manager holds the fault record until the context's bit is low. The registered answer
counts only while ``kill_valid`` is still high with the same ``kill_ctx``.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - kill while the last beat of one of the context's load chunks arrives
     - the beat is counted, the chunk is not drained, and the load completes ``ST_ABORTED``
   * - kill while a drained row of the context is being offered to the scratchpad
     - that row is written, later rows of the operation are not, status ``ST_ABORTED``
   * - kill while a store chunk of the context is staged
     - the chunk is dropped without a burst, its buffer is freed, status ``ST_ABORTED``
   * - kill against a store burst whose address is queued or accepted
     - the burst is sent whole, the store completes ``ST_ABORTED`` without waiting for it, and
       ``ctx_bursts`` stays high until its write response
   * - error response and kill on one operation
     - the burst drains, the operation completes ``ST_ABORTED``
   * - error responses on bursts of two contexts
     - each operation completes ``ST_BUSERR`` on its own; others of the same contexts are not
       affected
   * - a poisoned row in a store
     - no burst for the chunk that holds it, later chunks of the operation are dropped, status
       ``ST_UNCORR``; chunks already written stay written
   * - load and store of the same host bytes held together
     - order is free; software orders them with a fence
   * - a ring request of a context being killed
     - it is served, the acknowledge waits only for its address handshake, and ``ctx_bursts``
       stays high until its response has been passed on
   * - ring reads of killed or live contexts held by memory
     - other contexts' fetches and records go on, each context's fault record waits only for its
       own ring bursts
   * - kill while memory holds reads of the context
     - the load completes ``ST_ABORTED`` and the kill is acknowledged within a few cycles, its entry
       is freed, other contexts' operations proceed, and ``ctx_bursts`` falls after the last held
       beat
   * - held read of a killed load returns while a new operation holds the entry
     - the beats are dropped, an error on them pulses ``bus_err`` and nothing else, and the new
       operation is not affected
   * - reset with bursts in flight
     - all state is lost; the memory side must be reset too (interface specification, Reset)

Reset and idle
~~~~~~~~~~~~~~

Every control register is reset. While ``rst_n`` is low all AXI valid and ready outputs,
``iss_ready`` and ``ring_req_ready`` are low. ``ring_req_ready`` is high from the first cycle
after reset. ``iss_ready`` is a register and rises in the second cycle, so an operation offered
in the first cycle is taken in the second.

``dma_idle`` is a register that is high when no operation or ring request is held, no data ID or
credit is in use and the write data channel has nothing open.

Throughput
~~~~~~~~~~

With all 32 IDs busy, one ID carries 16 beats per round of memory latency, 16 beats of transfer
and 2 cycles from the handshake of its last beat to its next address (the planner cycle and the
address register). Against 512 cycles of latency that is 512 / 530, so our budget is 96 % of one
beat per cycle once the first data has arrived. Ring beats use the same read data channel and
take their share of it, but no data IDs.

Measured in ``dv/unit/dma_rate`` at 256 lanes, with a memory model that answers exactly 512 cycles
after each address and a scratchpad write port that refuses one cycle in eight:

.. list-table::
   :header-rows: 1

   * - case
     - issue to completion
     - data beats per cycle after the first
   * - one 65,536-word limb alone
     - 4,766 cycles
     - 0.965
   * - the same limb with a ring request every 160 cycles
     - 4,829 cycles
     - 0.951 (1.000 with the ring beats)

The test prints ``DMA limb load: 4096 beats in 4829 cycles`` and checks both rates against the
budget, counting ring beats in the second case. The first data arrives 522 cycles after issue.

Stores run below one beat per cycle. Staging asks for a row only when the landing queue has room
for it and for every row still in flight, because scratchpad read data cannot be held off. Store
throughput is not a target, but ``dv/unit/dma_rate`` holds a 4,096-word store at 256 lanes to the
444 cycles that the two-row flop queue took.

Verification
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - content
     - simulators
   * - ``dv/unit/dma``
     - 32 lanes; single load and store; 14 loads and stores of runs of 1 to 4 limbs with gather and
       scatter strides and unaligned addresses, under random latency (5 to 120 cycles),
       backpressure on every channel, interleaved out-of-order read data, random scratchpad grants
       and ring reads and records in parallel; SLVERR on a read and a write burst and DECERR on a
       read burst of three contexts, with clean loads and stores of two more alongside; a
       poisoned store word; a kill with loads and stores in flight and slow
       write responses; a kill while memory holds the context's reads for 6,000 cycles, with
       another context's load and store run to completion before they return (acknowledged in
       4 cycles, at most 200 allowed); a translation error; reset in mid-traffic and an operation in the first
       cycle after reset; four loads and four stores with ring traffic, 8 cycles of latency and
       scratchpad writes granted one cycle in ten; one ring read of each of four contexts held by
       memory for 4,000 cycles while two more contexts must finish at least 20 ring requests in
       1,000 cycles (48 measured). Ring traffic comes from six contexts, and every ring ID and
       response kind is checked. Read data and write responses must be taken
       on the cycle they are offered throughout.
     - Verilator, Icarus
   * - ``dv/unit/dma_rate``
     - 256 lanes; the load rate above, then a 4,096-word store checked word by word (256 beats in
       443 cycles with 40 to 80 cycles of latency, at most 444)
     - Verilator
   * - ``dv/unit/key`` (key and twiddle streamer)
     - also covers ``lmf_dma_ops``, ``lmf_dma_plan``, ``lmf_dma_xlt``, ``lmf_dma_ids`` and
       ``lmf_dma_drain`` at 16 lanes
     - Verilator, Icarus

Expected values come from the testbench itself: host memory and the scratchpad model are compared
word by word after every clean operation, and every write to the scratchpad model is checked for
its residue and for a page that some operation holds.

The testbench also checks in every cycle that ``ctx_bursts`` is high for every context with a
burst on the bus, and that it is low once the DMA is idle.

The checkers in ``dv/sva`` cover the five AXI channels (handshake hold, burst shape, 4 KB
boundary, write strobes, ``WLAST``, IDs, at most 32 data bursts, one burst per ring ID, no data ID
reused while in flight, nothing valid or ready in reset, idle with nothing in flight), the
translation and scratchpad handshakes, the staged-chunk handshake, the ID table, the operation
table, the row drain and the landing queue (no row lands on a full queue, the count stays within
the depth, and a row that is not taken stays). The FIFO and skid checkers of the common library are
bound as well.
Only ``dv/unit/dma_rate`` runs at a lane count where the landing queue is one register row.

Known limits
~~~~~~~~~~~~

- The measured 96.5 % is below the plan's 97 %, which left no cycle between a burst's last beat
  and the next address on its ID.
- A poisoned word stops a store at chunk granularity. At fewer than 256 lanes a chunk holds
  several rows, so clean rows that share a chunk with the poisoned one are not sent either.
- Timing is known before placement only. At full size, with the landing queue still in macros, the
  unit had 237 ps of setup slack at the slow corner (see the synthesis note). It has not been
  synthesized with the queue in flops.

Key and twiddle streamer
------------------------

The streamer (``lmf_key_top``) is the only user of the read-only key master. It runs KEY_LOAD
operations, which copy key limbs from host memory into the scratchpad, and it keeps two twiddle
slots that the NTT unit fills and reads through the twiddle service. Key data passes through a
64 KB store of row buffers and is used once. Twiddle tables stay in their slot while an operation
holds them, so the next transform with the same table needs no fetch.

The unit ports are those of the unit boundaries note (issue and completion, translation port
``XLT_P_KEY``, scratchpad port ``SPM_P_KEY_WR``, twiddle service on the slave side, register bus,
kill) and the ``m_axi_key_*`` master of the interface specification. Two outputs are added.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``key_idle``
     - out
     - 1
     - registered, no operation or twiddle request is held and no burst is in flight; it feeds
       ``STATUS.IDLE``
   * - ``ctx_bursts``
     - out
     - ``CTXS``
     - bit c is high while context c has a KEY_LOAD not yet completed or a key burst on the bus

The streamer decodes ``TW_INVAL`` (0x0200) on the register bus. A write with bit 0 set is applied
in the cycle of ``reg_wr_valid``. ``reg_rdata`` is always zero, because the register is write
only and the unit owns no other address.

Key loads
~~~~~~~~~

A KEY_LOAD fills the handle run ``DST`` to ``DST + CNT`` from ``ADDR``, limb i at
``ADDR + i * STRIDE``. It is handled exactly like a LOAD of the data DMA, with the same modules
for the operation table, the planner, the translation walk, the ID table and the row drain
(``lmf_dma_ops``, ``lmf_dma_plan``, ``lmf_dma_xlt``, ``lmf_dma_ids``, ``lmf_dma_drain``), so the
chunk rule, the 4 KB split and the completion statuses of the data DMA section apply unchanged.

- Up to four operations are held and they are planned strictly in issue order.
- The key store is 64 row buffers of 1 KB, the two 32 KB halves of the plan, in one
  ``lmf_ram_1r1w`` of 1,024 beats by 624 bits (80 ``fakeregfile_128x64`` macros at full size).
  A buffer is filled by one chunk, drained into the scratchpad a row at a time and freed, so key
  data is never used by a second request.
- With 32 bursts in flight, up to 32 more landed chunks can wait for the scratchpad.
- An uncorrectable word read from the key store stops the operation before the row that holds it
  is written, and the operation completes ``ST_RESIDUE``, so it is reissued once and fetched
  again.
- An SLVERR or DECERR on one of its bursts completes the operation ``ST_BUSERR``.

Burst and ID allocation
~~~~~~~~~~~~~~~~~~~~~~~

Key chunks and twiddle fills share IDs 0 to 31. A credit counter keeps the bursts in flight at 32
or fewer, as in the data DMA. In each cycle one ID can be given out, in this order:

1. the second burst of a key chunk that reaches a 4 KB boundary;
2. a twiddle fill burst;
3. a new key chunk.

A table fill therefore never waits behind the rest of a key limb. It waits only for the next ID to
come free, which under full key traffic is one burst time (16 cycles).

Read data is always accepted (``rready`` is high from the second cycle after reset). A beat is
looked up in the ID table as it arrives and written one cycle later, key beats into the key store
and twiddle beats into their slot.

Ordering
~~~~~~~~

- KEY_LOAD operations are planned in issue order, and their chunks in limb and address order.
  Rows reach the scratchpad in the order their chunks land.
- Twiddle requests are answered one at a time, in arrival order.
- When both slots are filling, slot 0 sends its bursts first.
- Key chunks and table fills share the read data channel in whatever order the memory returns
  them.

Twiddle slots
~~~~~~~~~~~~~

Each slot holds up to 192 beats (12 KB) with SECDED, in one ``lmf_ram_sp`` of 192 by 624 bits
(three ``fakeram7_256x256`` macros). A slot has a tag, a state, a binding count per context and a
set of contexts.

- The tag is the host address, the length in beats, the prime and the degree. It is live when a
  new request may bind to it.
- A context's binding count is the number of responses given to its requests for the slot minus
  the releases that name it in ``tw_release_ctx``. It is two bits wide, since the NTT unit holds
  at most two operations. The slot's binding count is the sum over the contexts.
- The context set holds the contexts bound to the slot that have not been killed. A context is
  added when its request is answered with the slot. It is removed when it is killed or when a
  release brings its own count to zero, so a context that releases while another stays bound
  leaves the set at once.

.. list-table::
   :header-rows: 1

   * - state
     - meaning
     - ``tw_slot_ready``
   * - FREE
     - no table
     - 0
   * - FILL
     - bursts being issued or awaited
     - 0
   * - READY
     - clean complete fill
     - 1

``tw_slot_err`` is a separate flag. It is set when a fill ends with an error response and stays
set until the slot starts its next fill. A slot in FILL or READY always holds a binding.

Requests
^^^^^^^^

The streamer holds one twiddle request at a time, so ``tw_req_ready`` is low while one is held. A
held request is answered with ``tw_rsp_valid`` one cycle after it was taken, as soon as one of
these applies.

1. A slot in FILL or READY has a live tag equal to the request. The request binds to it and no
   bursts are issued.
2. The request's context is being killed. It is answered with slot 0 and counted as a binding,
   with no fill and no context added, so the NTT unit can retire the aborted operation and
   release the slot.
3. A slot is FREE with no binding. The lowest such slot takes the tag, its error flag is cleared,
   it goes to FILL and the request binds to it.

Otherwise the request waits, which happens only while both slots hold bindings. The NTT unit holds
at most two operations and the one asking holds none, so one of the two slots is bound only by
operations that have completed and whose releases are on their way. The wait is a few cycles and
never depends on bursts on the bus.

Fills
^^^^^

A fill sends bursts of up to 16 beats from the table address, cut at the table end and at every
4 KB boundary, each burst on its own ID. Beats are written to their position in the slot as they
arrive. When the last beat is in and no error was seen, the slot goes to READY and
``tw_slot_ready`` rises.

A fill is abandoned (FILL to FREE) on the first error response, or when its context set becomes
empty. No further bursts are sent and the tag is no longer live. In the same cycle the slot raises
its bit of ``fill_drop`` to the ID table, which marks every table burst sent for that slot dead,
the one given an ID in that cycle included. The slot does not wait for them:

- It can take a new fill as soon as its last binding is released, so a bound operation still sees
  ``tw_slot_err`` and never reads a later table.
- A dead burst's beats are dropped by ID and never written, and its error response does not touch
  any slot. Its last beat still pulses ``twid_bus_err`` if the burst carried an error.
- A beat looked up before the burst was marked dead reaches the slot one cycle after the abandon.
  The slot is FREE then, since a new fill starts no earlier than that cycle, so the beat is
  ignored.

Dead table bursts hold their IDs and credits until they drain, like dead key bursts.

Tag lifetime
^^^^^^^^^^^^

A tag stays live from the start of its fill until one of these happens:

- the slot's last binding is released (READY goes to FREE);
- a ``TW_INVAL`` write;
- an uncorrectable word read from the slot;
- the fill is abandoned.

We clear the tag at the last release because the streamer does not see job ends. A table is
therefore shared by every request that arrives while some operation still holds it. This covers
the NTT unit's queued operation, which asks for its table while the running one still holds it. A
table that no operation holds is fetched again, which is what makes a table rewritten between two
jobs safe without software help.

After ``TW_INVAL`` or an uncorrectable word the slot keeps its data and its READY state for the
operations already bound, so they can finish reading it. New requests for the same tag miss and
fill the other slot when it is free.

Reads
^^^^^

``tw_rd_data`` is the corrected beat two cycles after ``tw_rd_valid``. If a word of the beat is
uncorrectable, ``tw_rd_uncorr`` is high with the data and the slot's tag stops being live. The NTT
unit then completes its operation ``ST_TWIDDLE``. The reissue asks for the table again and gets a
fresh fill. A slot is read only in READY and written only in FILL, so one RAM port per slot serves
both, and a checker asserts that they never meet.

Kill
~~~~

While ``kill_valid`` is high, the operations of ``kill_ctx`` are marked killed, its key chunks
are stopped and their data is discarded as in the data DMA, and the context is removed from the
context set of both slots.

A fill belongs to its slot, not to a context. It is neither counted against the context nor
waited for, and it completes as long as some other context is still bound to it. A fill with no
context left is abandoned as above.

A killed KEY_LOAD completes ``ST_ABORTED`` once only its bursts on the bus are left, and its entry
is freed while they drain, by the rules of the shared operation table and ID table (data DMA,
Kill). Twiddle fills are not owned by an operation, and their bursts are marked dead only when the
fill is abandoned. ``kill_ack`` is
formed in a register. It is high when every operation of ``kill_ctx`` has completed and no twiddle
request of the context is held. Key bursts still on the bus are shown in ``ctx_bursts`` until they
drain, and are not waited for. The answer counts only while ``kill_valid`` is still high with the
same ``kill_ctx``.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two requests for one tag while its fill is in flight
     - both bind to the same slot and share one fill
   * - a request for a tag held in a READY slot
     - it binds to the slot and nothing is fetched
   * - a request in the same cycle as the last release of its matching slot
     - the request binds, the count stays above zero and the slot stays READY
   * - the same table address asked for with another prime or degree
     - a miss, so the table is fetched into a free slot
   * - ``TW_INVAL`` during a fill
     - the fill completes and its bound operations read it, then the tag is not live
   * - ``TW_INVAL`` in the cycle a fill starts
     - that fill is also invalidated
   * - kill of one context while its fill is in flight and another context is bound
     - the fill completes for the other context
   * - kill of the only context bound to a fill
     - the fill is abandoned and its bursts drain dead, and the slot takes a new fill once the
       killed operation has released it
   * - error response on a fill shared by two contexts
     - the fill is abandoned, ``tw_slot_err`` rises, and the NTT unit completes both operations
       ``ST_BUSERR``
   * - error response and kill of a bound context together
     - as an error response; the killed context's operation completes ``ST_ABORTED``
   * - release and kill of the same context in one cycle
     - the count drops by one and the context leaves the set
   * - release by one of two contexts bound to a fill, then a kill of the other
     - the set is empty at the kill, so the fill is abandoned as for the only bound context
   * - a request while both slots hold abandoned fills whose bursts memory still holds
     - the slots are FREE, so the request takes the lower one as soon as its bindings are released
   * - a dead burst of an abandoned fill returning while its slot fills another table
     - its beats and error response are dropped by ID, and ``twid_bus_err`` still counts the error
   * - a key load and a table fill of one context when the context is killed
     - the key load completes ``ST_ABORTED`` and the kill is acknowledged without waiting for its
       bursts, which stay in ``ctx_bursts`` until they drain; the fill follows the two rows above
   * - reset
     - every slot is FREE with no tag, binding or error

Reset and idle
~~~~~~~~~~~~~~

Every control register is reset. While ``rst_n`` is low the AXI valid and ready outputs,
``iss_ready`` and ``tw_req_ready`` are low. ``tw_req_ready`` is high from the first cycle after
reset and ``iss_ready`` from the second. ``key_idle`` is a register that is high when no
operation or twiddle request is held, no slot is in FILL, and no ID or credit is in use.

Verification
~~~~~~~~~~~~

``dv/unit/key`` runs at 16 lanes in Verilator and Icarus, with the key store model and models of
the NTT side of the twiddle service, the scratchpad write port and the translation port.

.. list-table::
   :header-rows: 1

   * - case
     - checks
   * - 8 key loads of 1 to 4 limbs, strided and unaligned, with random latency, backpressure and
       interleaved out-of-order data
     - clean completion, every word in the scratchpad model
   * - a 160-beat table across a 4 KB boundary
     - at least 11 bursts, every beat read back
   * - tag hit while bound, miss after the last release
     - no fetch for the hit, a fetch for the miss
   * - two requests for a tag under fill
     - same slot, 12 bursts in all
   * - table rewritten at the same address with a new prime
     - other slot, fetched again, new contents read back
   * - ``TW_INVAL`` on a bound slot and during a fill
     - the fill completes, the next request fetches again
   * - kill during a fill with another context bound, and with none
     - completion for the other context; no rise of ``tw_slot_ready`` for the abandoned fill and
       a fetch for the next request
   * - shared fill released by one context, then the other context killed before its release
     - no rise of ``tw_slot_ready``, the fill drains, and the next request fetches again
   * - two fills of killed contexts whose reads memory holds for 4,000 cycles, one with SLVERR,
       then two live tables
     - the first live table ready in at most 400 cycles with all 24 dead bursts still held, the
       second filling in the other slot while they return, both read back clean, one
       ``twid_bus_err`` pulse
   * - kill with key bursts in flight
     - ``ST_ABORTED``, ``ctx_bursts`` high while a key burst of the context is in flight, the other
       context's load clean
   * - kill while memory holds the context's key reads for 6,000 cycles
     - acknowledged in 4 cycles (at most 200 allowed), another context's key load clean before the
       held reads return, ``ctx_bursts`` low once they have
   * - SLVERR on a fill shared by two contexts
     - ``tw_slot_err`` seen by both, cleared by the slot's next fill
   * - two bits flipped in a twiddle slot word and in a key store word
     - ``tw_rd_uncorr`` and a fetch for the next request; ``ST_RESIDUE`` for the key load
   * - reset with key loads and a fill in flight, then a key load in the first cycle after reset
     - slots empty after reset, the load clean

The checkers in ``dv/sva`` cover the read address and data channels (hold, burst shape, 4 KB
boundary, IDs below 32, at most 32 bursts, at most two bursts on one ID, nothing valid or ready in
reset), the translation and scratchpad handshakes, the twiddle service (responses follow requests,
ready and error never together, the uncorrectable flag two cycles after a read), the slot rules
(bindings balance, no read during a fill, no read before READY, no slot in FILL or READY without
a binding, no request waiting while a slot has no binding),
and the shared operation table, ID table and row drain.

Known limits
~~~~~~~~~~~~

- A table that no operation holds is fetched again, even within one job. Back-to-back transforms
  share it only through the NTT unit's queued operation.
- Dead bursts keep their IDs and credits until memory answers them. An abandoned fill of 192 beats
  holds up to 12, so three such fills whose reads memory holds take every ID, and live key loads and
  fills wait for those reads.
- Timing is known before placement only. At full size the unit has 225 ps of setup slack at the
  slow corner (see the synthesis note).

Dependency scoreboard and issue
-------------------------------

The scoreboard (``lmf_sb_top``) holds every micro-operation in a 32-entry window from dispatch to
retire. An entry is bound through the memory manager when it enters the window, waits there until
its hazards have cleared and its pages are reserved, is issued to one of six unit kinds, and leaves
through the retire port when its final completion has arrived. The window slot number is the tag
that the entry carries on every port.

Because operands are bound at dispatch, a reader holds its source version before any younger writer
of that handle exists, so there is no write-after-read wait. The scoreboard orders writers of a
handle (write after write), readers behind writers (read after write), FENCE and JOB_END, and the
page reservations of writers within a context.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``lmf_sb_top``
     - dispatch and binding register, completion and kill input registers, per-context counts,
       retire port, kill acknowledge, reissue token
   * - ``lmf_sb_slot``
     - one window entry: micro-operation, phase, retry flag, reservation state (32 instances)
   * - ``lmf_sb_decode``
     - opcode to issue port, hazard class and handle runs
   * - ``lmf_sb_order``
     - program-order matrix and dependence matrix
   * - ``lmf_sb_issue``
     - per-port selection, issue limit, offer registers
   * - ``lmf_sb_rsv``
     - reservation requests in program order, open-request FIFO, quota rule
   * - ``lmf_sb_fault``
     - per-context fault hold, blocked flags, fault port

Ports
~~~~~

Widths in capitals are the ``LMF_`` macros of the shared include. The six issue and completion
groups are prefixed with ``mau``, ``ntt``, ``perm``, ``scale``, ``dma`` and ``key``.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``disp_valid``, ``disp_ready``, ``disp_uop``
     - in, out, in
     - 1, 1, ``UOP_W``
     - dispatch from the expander, program order per context
   * - ``sb_ctx_credit``
     - out
     - ``CTXS``
     - bit c high while context c holds fewer than ``CTX_CREDIT`` entries
   * - ``sb_ctx_empty``
     - out
     - ``CTXS``
     - bit c high while context c holds no entry
   * - ``<k>_iss_valid``, ``<k>_iss_ready``
     - out, in
     - 1, 1
     - issue handshake to unit kind k
   * - ``<k>_iss_uop``, ``<k>_iss_tag``, ``<k>_iss_retry``
     - out
     - ``UOP_W``, ``TAG_W``, 1
     - micro-operation, slot, reissue flag
   * - ``<k>_cpl_valid``, ``<k>_cpl_tag``, ``<k>_cpl_status``
     - in
     - 1, ``TAG_W``, ``STATUS_W``
     - completion pulse of unit kind k
   * - ``bind_valid``, ``bind_ready``, ``bind_tag``, ``bind_uop``
     - out, in, out, out
     - 1, 1, ``TAG_W``, ``UOP_W``
     - binding of a dispatched entry
   * - ``bound_valid``, ``bound_tag``, ``bind_err``, ``bind_err_code``
     - in
     - 1, ``TAG_W``, 1, ``FAULT_W``
     - binding result of one slot, failed when ``bind_err`` is high
   * - ``rsv_req_valid``, ``rsv_req_ready``, ``rsv_req_tag``
     - out, in, out
     - 1, 1, ``TAG_W``
     - reservation request of a writer
   * - ``rsv_rsp_valid``, ``rsv_rsp_fit``
     - in
     - 1, 1
     - answer to the oldest open request
   * - ``ret_valid``, ``ret_tag``, ``ret_commit``
     - out
     - 1, ``TAG_W``, 1
     - retire pulse, at most one per cycle
   * - ``jend_valid``, ``jend_ctx``
     - out
     - 1, ``CTX_W``
     - JOB_END retired with commit, in the cycle of its retire pulse
   * - ``kill_valid``, ``kill_ctx``, ``kill_ack``
     - in, in, out
     - 1, ``CTX_W``, 1
     - context kill and its acknowledge
   * - ``flt_valid``, ``flt_ctx``, ``flt_code``, ``flt_info``
     - out
     - 1, ``CTX_W``, ``FAULT_W``, 32
     - context fault found by the scoreboard
   * - ``evt_retry``
     - out
     - 1
     - pulse per reissue, in the first cycle that the reissue is offered
   * - ``evt_retire_clean``
     - out
     - 1
     - pulse with the retire pulse of an entry that completed ``ST_CLEAN``

All outputs except ``disp_ready`` and ``kill_ack`` come from registers or from registered state
through a slot multiplexer (``iss_uop``, ``iss_tag``). ``disp_ready`` depends on ``bind_ready`` and
on the context field of ``disp_uop``. The memory manager drives ``bind_ready`` and the binding
result from registers. ``disp_ready`` also depends on the registered kill, because a dispatch of the
context under kill is taken at once. ``kill_ack`` depends on ``kill_valid`` and ``kill_ctx``.

Window
~~~~~~

A dispatch is taken when a slot is free, the context of ``disp_uop`` holds fewer than ``CTX_CREDIT``
(8) entries, and the binding register is empty or is being taken in the same cycle. Free slots are
taken round robin. The memory manager closes a slot's record a few cycles after its retire pulse and
binds the slot again only after that, so a slot that has just left the window is the last to be
reused. Four contexts can fill the window, so a context with credit may still wait for a slot.

Every dispatched entry is presented on the binding port in dispatch order, FENCE, JOB_END and NOP
included, so the memory manager sees every tag and binds nothing for those three. The binding port
is one register, so dispatch runs at one per cycle while ``bind_ready`` is high. The transfer only
hands the entry over. Its result comes later with ``bound_valid`` and its slot in ``bound_tag``, and
the entry stays in the bind phase until then, so it can neither ask for pages nor issue. An entry
whose binding failed holds no reference, so it leaves the window with no retire pulse and faults its
context with the code in ``bind_err_code``. Every other entry gets exactly one retire pulse.

The memory manager's bind stepper holds one micro-operation that it is stepping and up to four more
in a queue behind the port, and ``bind_ready`` is high while the queue has room. The queue keeps
dispatch going while bind steps wait for room in the deferred drop queue. It starts the next micro-operation in
the cycle in which the current one sends its last step, or at once when it holds nothing. A
micro-operation with nothing to bind spends one cycle in the stepper. Each step carries a marker
through the two cycles to its result at stage 1 of the control pipeline, where the errors of one
micro-operation are gathered. The slot record is marked bound one cycle after the last result,
together with the bind table copy of the translation ports, and ``bound_valid`` follows one cycle
later. A source step that reads a handle in the cycle after the previous micro-operation wrote it
takes the written word from the bind lane's forwarding register, so back-to-back binds of one
handle see the same versions as binds one at a time. The retire stepper likewise loads the next
retire in the cycle in which the current one sends its last step. A retire whose slot record holds
no limb (NOP, FENCE, JOB_END, or an entry bound while its context was closing) never enters the
retire queue. Its record is closed at the edge that takes the pulse, through a second close port of
the slot record, because it has no handle to commit and no charge to return. The stepper therefore
spends its cycles on limb steps alone, and a stream that is mostly NOPs does not hold up the closing
of the slots that the bind stepper waits for. The ``mmu`` unit test checks both rates with 96 NOPs
of 8 contexts over the 32 tags, each retired as its result returns, and with 8 contexts that each
load four limbs and add them to themselves in the next micro-operation, which must find the loaded
versions.

The control pipeline runs two lanes side by side, each with a read stage and an update stage in
front of two reference count stages:

- The bind lane takes the bind steps (``B_SRC``, ``B_DST``, ``B_SCR``). It reads and writes the
  latest word of the handle table, writes the bind table and raises or sets reference counts.
- The release lane takes deferred drops first, then retire steps (``R_SRC``, ``R_DST``,
  ``R_SCR``), and sweep steps in the cycles that no retire step takes. A waiting sweep step goes
  anyway once one retire step has passed it in a kill, or four in a job release. It reads the bind table,
  reads and writes the committed word, and lowers reference counts. A sweep step also reads and
  clears the latest word.

The handle table keeps the latest and committed words in separate RAMs per context bank, so each
lane has its own ports. A sweep step uses the latest bank of a context whose bind steps have all
left the bind lane, and the context takes no bind step until the sweep ends, so the lanes never
meet in one bank. Each lane forwards its own last handle write.

A sweep visits only the handles that can hold a version. The sweep engine keeps one bit per handle
of every context (4,096 flops, reset synchronously). A ``B_DST`` step of a writer other than FREE
marks its handle when the control pipeline takes it, and the engine clears the mark when it picks
the handle for a sweep step. Only such a step puts a version in a latest word, and a committed word
only takes the version of a retire whose ``B_DST`` came after the context's last sweep, because a
commit that arrives once the close has started is applied as a discard. A FREE writes zero to both
words. So every handle that holds a version is marked when its sweep starts, and a marked handle
that a FREE has since emptied costs one step.

- The engine searches the context's 256 marks in 16 groups of 16 and keeps the next handle in a
  register, so it can offer a step in every cycle.
- A sweep of n marked handles takes n steps and ends with the last of them. A sweep that finds no
  mark ends one cycle after its bind wait.
- The context takes no bind step while its sweep runs, so a mark never meets the clear of the same
  handle. The mark is written last, so a handle would be kept for the next sweep if it did.

A reference count is kept as an up count, written by the bind lane, and a down count, written by the
release lane, and the count is their difference modulo 256. The release lane reads a copy of the up
count and forwards the bind lane's stage-2 result and its two pending writes. A bind-lane operation
counts as issued before the release-lane operation beside it. The bind lane never lowers a count,
so the version that a destination bind replaces, or that a FREE unmaps, goes to the deferred drop
queue, and only the release lane releases versions. An increment always comes from a source bind
that reads the latest mapping, and that mapping's own reference is dropped only through the
deferred drop queue or the sweep, at least four cycles later, so no version is released ahead of an
increment bound to it. A release writes the down count to zero and the next SET writes the up count.
The down counts are banked 16 ways by version and cleared with the handle table after reset,
because a version handed out for the first time has never been released.

Each entry then passes through these phases:

.. list-table::
   :header-rows: 1

   * - phase
     - meaning
     - leaves when
   * - bind
     - waiting for its binding result
     - ``bound_valid`` names its slot
   * - wait
     - bound, waiting for hazards, pages and a port
     - picked for issue, done (control entries), dropped by a kill
   * - offer
     - on its port's offer register
     - the unit takes it
   * - run
     - at its unit
     - completion
   * - retry
     - first ``ST_RESIDUE`` or ``ST_TWIDDLE`` seen, waiting to reissue
     - picked for reissue, dropped by a kill
   * - done
     - final, waiting for the retire port
     - retire pulse sent

``sb_ctx_credit`` and ``sb_ctx_empty`` are registered from the per-context entry counts, which
change at the edge that allocates or frees a slot. A slot is freed at the edge that loads its retire
pulse, so the counts run one cycle ahead of the retire port.

Hazard rules
~~~~~~~~~~~~

Hazards are found once, at dispatch, by comparing the handle runs of the new entry with those of
every older entry of its context still in the window. The runs of each opcode are those of the
operand table in the unit boundaries note. An opcode that no unit defines is given all three
sources and the destination as runs, so that its hazards are never missed.

- Read after write. A source waits until every older writer of an overlapping handle has retired
  clean.
- Write after write. A writer, FREE included, waits until every older writer of an overlapping
  handle has retired.
- FENCE and JOB_END wait until every older entry of the context has retired, and every younger
  entry of the context waits until they have retired.
- FREE has only its write-after-write wait. It retires with commit as soon as that wait is over,
  and its retire unmaps the handle while older readers keep their own references.

The result is a dependence row per entry in a 32 by 32 matrix, next to a program-order matrix that
holds the older entries of the same context. A row is written at dispatch, and the column of an
entry is cleared in both matrices at the edge at which it leaves the window. An entry is ready when
its row is empty, so no cycle compares the whole window. An entry that leaves on an uncommitted
retire also clears its column. This does not release its readers, because an uncommitted retire
happens only in a context that is faulted or being killed, and such a context issues nothing more.
The read-after-write wait therefore ends only on a clean retire.

An entry that leaves in the cycle in which a new entry of its context is dispatched is not entered
in the new row. Its retire pulse reaches the memory manager at least one cycle before the new
entry's binding.

Reservations
~~~~~~~~~~~~

Every writer except FREE needs its destination and scratch pages charged to the context's
reservation before it issues. Writers of a context ask in program order: only the oldest writer of
the context still without pages (bound or not) may ask. It asks as soon as it is bound, without
waiting for its hazards, so that independent writers behind it are not held up. One request is
presented at a time, and the tags of open requests wait in a FIFO of 16, one per context, for their
answers.

A writer that does not fit asks again after the next retire of its context. If a retire of its
context happens while its request is open, it asks again at once after a no-fit answer, because
that answer may not have counted the retire.

The quota rule below relies on these rules for the memory manager:

- It applies retire pulses that have limb steps in the order sent, and a pulse with none in its own
  cycle. It applies each one before a later binding of the same tag, before the answer to a later
  reservation request and before a later release of the context (end of job or kill).
- An answer counts the pages of every version whose last reference was dropped by a retire pulse
  sent before the request. It may credit them when the reference drops, or it may hold the answer
  until its release engine has credited them.
- A retire pulse of a writer that was charged but never issued returns its charge.
- A request is not answered in the cycle in which its context's release begins. It is answered
  later against the shrunken peak, so a charge never lands on a peak that did not count it.

Quota rule
~~~~~~~~~~

A writer that does not fit faults its context with ``LMF_FAULT_QUOTA`` only when all of these hold:

- it is the oldest entry of its context in the window;
- no retire of its context happened since it asked;
- the context is not already faulted or being killed.

When the writer is the oldest entry, every older micro-operation has retired, and no younger writer
holds pages, because pages are granted in program order. Younger readers hold only versions that are
mapped at the writer's point in program order, or versions whose writers have no pages yet. The
context therefore holds at most the pages of the job run one micro-operation at a time, and, with a
memory manager that follows the rules above, a job that declared that peak always fits. A job whose writer waits only for other contexts (a STORE held
by another context's DMA traffic, for example) is never faulted, because the held entry is older
than the writer.

Issue policy
~~~~~~~~~~~~

Each port chooses the oldest ready entry of each context for its unit kind and then one context by
round robin, with its own arbiter per port. A port can take a new entry when its offer register is
empty or its unit takes the current offer in the same cycle. At most three ports take a new entry in
a cycle. Ports are served from a start position that moves on by one whenever the limit turns a port
away, so no unit kind is starved.

The chosen entry is loaded into the port's offer register, which drives ``iss_valid``, ``iss_tag``
and ``iss_retry``. ``iss_uop`` is read from the window slot named by the offer register. The offer is
held until the unit takes it, unless its context is killed (see Kill below). An entry that becomes
ready at an edge is offered from the cycle after the next edge.

An entry in the retry phase is ready only while it holds the reissue token, which passes round robin
among the entries in the retry phase, one per cycle. At most one reissue is therefore picked per
cycle, and ``evt_retry`` counts every one.

Completion, retire and reissue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Completions and the kill are registered before they act. A completion whose input cycle has
``kill_valid`` high for the entry's context is handled as under kill.

.. list-table::
   :header-rows: 1

   * - completion
     - action
     - ``ret_commit``
     - fault code
   * - any status, under kill
     - retire
     - 0
     - none
   * - ``ST_CLEAN``
     - retire
     - 1
     - none
   * - first ``ST_RESIDUE``
     - reissue in place
     - none yet
     - none
   * - first ``ST_TWIDDLE``
     - reissue in place
     - none yet
     - none
   * - ``ST_RESIDUE`` after a reissue
     - retire
     - 0
     - ``LMF_FAULT_RESIDUE``
   * - ``ST_TWIDDLE`` after a reissue
     - retire
     - 0
     - ``LMF_FAULT_TWIDDLE``
   * - ``ST_UNCORR``
     - retire
     - 0
     - ``LMF_FAULT_UNCORR``
   * - ``ST_BUSERR`` on the DMA port
     - retire
     - 0
     - ``LMF_FAULT_DATA_BUS``
   * - ``ST_BUSERR`` on the key port
     - retire
     - 0
     - ``LMF_FAULT_KEY_BUS``
   * - ``ST_BUSERR`` on the NTT port
     - retire
     - 0
     - ``LMF_FAULT_TWIDDLE``
   * - ``ST_BUSERR`` on another port
     - retire
     - 0
     - ``LMF_FAULT_DATA_BUS``
   * - ``ST_ADDR``
     - retire
     - 0
     - ``LMF_FAULT_ADDR``
   * - ``ST_ABORTED`` outside a kill, or an undefined status
     - retire
     - 0
     - ``LMF_FAULT_ABORT``

A reissue keeps the slot, the tag, the hazard position, every binding and the reservation, and
sends nothing to the memory manager. It goes to the same port with ``iss_retry`` high. Dependants
of the entry stay blocked until it retires.

Control entries (FENCE, JOB_END, FREE, NOP) never issue. They become done with commit when their
hazards have cleared and their context is neither faulted nor being killed.

Done entries leave through the retire port one per cycle, chosen round robin by slot. The slot is
freed and its column cleared at the edge that loads the retire pulse. ``jend_valid`` and
``jend_ctx`` are driven with the retire pulse of a JOB_END that commits. A completion at input edge
C gives the retire pulse in the cycle after edge C+2 at the earliest, and a dependant's
``iss_valid`` one cycle after that pulse.

Faults
~~~~~~

A fault is found by a failing completion, a failed binding or the quota rule. The first fault of a
context is held in a per-context register until the fault port sends it, round robin across
contexts, one per cycle. A second fault of the same context found before the first was sent is not
reported, and one found after it is reported again. When several faults of one context are found in
one cycle, the completion of the lowest port is held first (the port order is ``mau``, ``ntt``,
``perm``, ``scale``, ``dma``, ``key``), then the binding error, then the quota rule.

From its first fault until its kill is acknowledged, a context is blocked. It issues, reissues and
asks for pages no more, and its control entries do not retire, so its queued work waits for the
kill.

.. list-table::
   :header-rows: 1

   * - ``flt_info`` bits
     - content
   * - [4:0]
     - slot of the entry
   * - [15:8]
     - its opcode
   * - [18:16]
     - completion status, zero for a binding error or the quota rule
   * - [21:20]
     - cause: 0 completion, 1 binding, 2 quota rule
   * - others
     - zero

Kill
~~~~

While ``kill_valid`` names a context, the scoreboard:

- drops the context's entries in the wait and retry phases at once, as done without commit;
- lets entries in the bind phase finish their binding, then drops them;
- lets an entry with an open reservation request take its answer, then drops it;
- withdraws an offered entry that its unit does not take in that cycle, drops it as done without
  commit, and lets the port load its next choice at the same edge;
- leaves entries in the run phase to their units, which complete them ``ST_ABORTED``;
- issues nothing of the context and takes no reservation for it;
- takes every dispatch of the context from the cycle after the kill starts and drops it, with no
  slot, no binding, no retire pulse and no change to the context's entry count.

A dispatch of the context taken in the first cycle of the kill enters the window and is dropped
after its binding, like the other entries in the bind phase.

``kill_ack`` is high while ``kill_valid`` names the context, the context holds no entry, its last
retire pulse has been sent and no fault report of it is waiting. It never waits for a free slot,
so a window full of other contexts' work does not hold it. ``kill_valid`` is registered first, so
the acknowledge comes one cycle after the kill at the earliest. The context's blocked flag is
cleared with the acknowledge.

Events in one cycle
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - events
     - outcome
   * - completion of an entry and the start of its context's kill
     - retire without commit, no reissue, no fault report
   * - first ``ST_RESIDUE`` and the kill of its context
     - no reissue, retire without commit
   * - kill of an entry waiting in the retry phase
     - dropped without commit and without a reissue
   * - kill of an entry whose reissue is already offered
     - the offer is withdrawn and the entry retires without commit and without a fault report
   * - kill of an offered entry and ``iss_ready`` in one cycle
     - the unit takes it and completes it ``ST_ABORTED``
   * - two completions of one context
     - both act in the same cycle. Each retires on its own pulse. If both fail, the fault of the
       lower port is reported and the other is dropped
   * - dispatch of an entry that reads or writes a handle whose older writer leaves in that cycle
     - no dependence on the leaving entry. Its retire pulse precedes the new binding
   * - dispatch and retire of entries of a context being killed
     - the dispatch is taken and dropped without a slot, and ``kill_ack`` is low in that cycle
       because of the retire pulse
   * - dispatch of a context being killed with no free slot
     - taken and dropped, and ``kill_ack`` does not wait for a slot
   * - retire of a context and its writer's reservation request
     - the writer counts the retire and asks again after a no-fit answer
   * - no-fit answer and the kill of the writer's context
     - no quota fault
   * - binding error in a context being killed
     - the entry leaves with no retire pulse, and ``LMF_FAULT_PARAM`` is reported

Protocol model
~~~~~~~~~~~~~~

The protocol models in the protocol model note bind at dispatch, as this design does. Their rules map onto the scoreboard as follows.

- Rule 1 (an entry counts as retired only once the memory manager has applied its retire). The
  retire port has no acknowledge. Its place is taken by the ordering rules of the reservation
  section: retire pulses are sent in program order where it matters (a FREE after the commit it
  waits for), and the memory manager applies them in order before later bindings, answers and
  releases.
- Rule 2 (write after read) does not apply, because a reader is bound at dispatch.
- Rule 3 holds, except that the charge is made at the reservation request, before issue.
- Rule 4 holds for the scoreboard's part (next writer to be granted, oldest entry). The release
  queue and table pipeline terms come from the memory manager as ``rsv_rsp_final``, since the
  scoreboard cannot see them. A refusal that is not final does not fault the context.
- Rule 6 differs. An unissued entry already holds its bindings, so a kill drops it through a
  discarding retire pulse.
- Rule 9 does not hold. With binding at dispatch a handle has one version in flight per unretired
  writer of it in the window, up to ``CTX_CREDIT``, and a new binding must name the youngest of them.
  Write after write still commits them in program order.

The four counterexamples that concern the scoreboard are directed cases of ``sb_directed``, run
against a memory manager model that applies retires late and credits released versions through a
slow release engine. The four ``mmu_cex`` unit tests (version numbers handed out twice, lost count
updates, commit after the sweep, stale latest version) drive the memory manager alone.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus and check
   * - ``sb_cex_close_discard``
     - kill one cycle after a writer's binding, retires applied 30 cycles late. Both writers leave
       through discarding retire pulses before ``kill_ack``, and the release finds every page back
   * - ``sb_cex_free_after_commit``
     - LOAD a, FREE a, LOAD a, FREE a with retires applied 20 cycles late. Each FREE is sent after
       the commit it waits for and finds a mapped
   * - ``sb_cex_quota_waw``
     - a job declaring 1 page runs LOAD a, FREE a, LOAD a, STORE a with retires applied 20 cycles
       late. The second LOAD waits, and the job ends without a fault
   * - ``sb_cex_quota_release``
     - a job declaring 2 pages runs LOAD a three times while the release engine (one version per
       12 cycles) works through another context's six versions. The third LOAD waits for the
       credit, and the job ends without a fault

With a memory manager model that answers without waiting for late retires and releases, both quota
cases fault, so the answer rule is needed.

Reset
~~~~~

Every control register is reset by ``rst_n``. During reset ``disp_ready`` and ``kill_ack`` are low
and every pulse output is low. A dispatch offered in the first cycle after reset is taken.

Timing
~~~~~~

Every decision is made from registered state. Completions and the kill are registered before they
act, and readiness, hazard rows and the reissue token are registered. The longest paths are the
issue selection (readiness, oldest per context, context round robin, issue limit, phase update) and
the dispatch compare of the new runs against 32 destination runs.

``lmf_sb_top`` alone was synthesized with the unit synthesis script (Yosys and OpenSTA, ASAP7 slow
corner, 2.5 ns clock, 0.5 ns input and output budgets, no placement):

.. list-table::
   :header-rows: 1

   * - cells
     - flip-flops
     - area
     - worst setup slack
   * - 124,257
     - 15,136
     - 17,335 um2
     - +330 ps

Most of the area is the micro-operations held in the window (32 x 328 bits) and the six 32-way read
multiplexers of the issue ports.

Verification
~~~~~~~~~~~~

The testbench models the expander, the memory manager (bindings, version reference counts, a
page-count reservation model and release checks), the six units (random latency, random or forced
statuses, aborts under a kill), the context manager and the reliability unit, and checks every port
event against a program-order reference. It checks that:

- no entry issues before every older writer of its sources has retired with commit, and no writer
  before every older writer of its destination has retired;
- every source version is committed and held when an entry issues and when it completes, reissues
  included;
- writers of a handle commit in program order, and every entry retires exactly once;
- a reissue goes to the same port with the same tag and ``iss_retry``, after exactly one
  ``ST_RESIDUE`` or ``ST_TWIDDLE``;
- FENCE and JOB_END retire after every older entry, and nothing younger issues before them;
- reservations are asked in program order, and a job that declared its exact sequential peak never
  faults;
- ``kill_ack`` comes only when nothing of the context is left, and no page or reference leaks when
  a context is released.

The memory manager model returns each binding result in transfer order, 1 to 6 cycles after the
transfer, and in the cycle after it in the directed cases. In the first half of the random test,
half of the reservation answers are decided when the request is taken, which is the most out-of-date
accounting that the memory manager is allowed to use. The second half runs with retires applied 3
cycles late and a release engine that credits one version every 2 cycles.

Bound checkers cover every handshake, tags in flight, retire and fault pulses, the credit and empty
outputs, the order matrices, the phase rules of every slot and the issue limit.

.. list-table::
   :header-rows: 1

   * - test
     - content
   * - ``sb``
     - random hazard traffic over eight contexts on fixed seeds, residue failures (half of those on
       the NTT port as ``ST_TWIDDLE``), faults, host aborts, reservations at the exact sequential
       peak, a reset in mid-traffic and a dispatch in
       the first cycle after it
   * - ``sb_directed``
     - the directed cases below

Directed cases of ``sb_directed``. Each starts from reset with its program queued, so its first
dispatch is taken in the first cycle after reset.

.. list-table::
   :header-rows: 1

   * - case
     - what is checked
   * - ``free_behind_stalled_reader``
     - y = NTT(x) waits for a held NTT unit, FREE x retires first, and the NTT still reads the old x
       (design review row 11)
   * - ``free_behind_inflight_writer``
     - FREE x waits for the LOAD of x in flight, and an independent entry does not
   * - ``ntt_retry_younger_writer``
     - y = NTT(x) fails once after a younger x = a*b has committed, and the reissue reads the old x
       (design review row 1)
   * - ``inplace_ntt_retry``
     - x = NTT(x) fails once, and the younger writer of x waits for the reissue to retire
   * - ``inplace_mac_retry``
     - x = MAC(p, q, x) fails once and is reissued from the same three versions
   * - ``quota_exact_peak``
     - a job declaring exactly its peak (x and y of 64 pages, STORE x held by another context's
       DMA transfer, FREE x, z = NTT(y) needing 128 pages) waits and does not fault
       (design review row R2-5)
   * - ``quota_under_declared``
     - the same job declaring 128 pages faults with ``LMF_FAULT_QUOTA``, only after the STORE has
       retired, and the NTT never issues
   * - ``kill_issued_and_unissued``
     - a kill drops two unissued entries at once, waits for two aborted ones, drops JOB_END, and a
       second context finishes its job
   * - ``three_issues``
     - four entries of four unit kinds become ready at one edge, three issue in one cycle and the
       fourth in the next
   * - ``fence_order``
     - FENCE retires after the older entry, the younger one issues after the FENCE, JOB_END retires
       last, and another context is not held
   * - ``binding_error``
     - a STORE of an unloaded handle faults with ``LMF_FAULT_UNMAPPED``, a STORE refused by the
       memory manager model as a prime mismatch faults with ``LMF_FAULT_PARAM``, and both leave
       without a retire pulse
   * - ``fault_codes``
     - second residue failure, ``ST_UNCORR``, bus errors on the DMA, key and NTT ports and
       ``ST_ADDR`` give their codes, one report each, and each failing entry retires before its kill
   * - ``twiddle_codes``
     - ``ST_TWIDDLE`` is reissued once like ``ST_RESIDUE``. Twice gives ``LMF_FAULT_TWIDDLE``, then
       clean commits with no fault, ``ST_RESIDUE`` then ``ST_TWIDDLE`` gives
       ``LMF_FAULT_TWIDDLE``, and ``ST_TWIDDLE`` then ``ST_RESIDUE`` gives ``LMF_FAULT_RESIDUE``
   * - ``completion_meets_kill``
     - a clean completion and a first residue failure in the cycle that the kill starts retire
       without commit, without a reissue and without a fault
   * - ``reissue_meets_kill``
     - an entry waiting in the retry phase behind another context's offer is dropped by the kill
       without a reissue
   * - ``two_completions_clean``, ``two_completions_failing``
     - two completions of one context in one cycle, both clean, then both failing
   * - ``dispatch_meets_retire``
     - a sweep of dispatch delays puts the dispatch of a reader of x in the cycle that the writer of
       x leaves the window, at least once
   * - ``full_window``
     - four contexts at their credit fill the window, and a fifth context with credit waits
   * - ``kill_full_window``
     - as ``full_window``, then the fifth context is killed with its LOAD offered. The kill is
       acknowledged within 8 cycles, the LOAD is dropped, and the 32 held entries stay
   * - ``kill_offered_entry``
     - the DMA unit takes nothing while a LOAD of one context sits in its offer register. The kill
       of that context is acknowledged within 8 cycles, the LOAD retires without commit and without
       an issue, and the port then offers another context's LOAD
   * - ``sb_cex_close_discard``, ``sb_cex_free_after_commit``, ``sb_cex_quota_waw``,
       ``sb_cex_quota_release``
     - the protocol model's counterexamples, described in its section above

Results
^^^^^^^

Run with ``dv/scripts/run_test.sh`` on a shared 8-core host. Icarus runs the random test at a third
of the Verilator length.

.. list-table::
   :header-rows: 1

   * - test
     - Verilator 5.052 (checkers on)
     - Icarus 13
   * - ``sb``
     - pass, 1,751 issues, 34 reissues, 10 kills, 733 no-fit answers, 1 ``ST_TWIDDLE``
     - pass, 632 issues, 12 reissues, 4 kills, 273 no-fit answers, 2 ``ST_TWIDDLE``
   * - ``sb_directed``
     - pass, 29 cases
     - pass, 29 cases

We also applied single-line faults to a copy of the RTL and ran them under Icarus. Each of these was
caught: a missing write-after-write or source-2 compare, a missing FENCE dependence, FREE not
treated as a writer, issue without the hazard check, reservations out of program order, the quota
rule without the oldest-entry or retire-seen terms, a second residue failure reissued, completions
under kill committed, control entries retiring in a blocked context, ``kill_ack`` without the empty
check, an issue limit of four, ignored binding errors, a wrong twiddle fault code, ``jend_valid``
without commit and an off-by-one credit.

No coverage, formal or mutation-table runs have been made for the scoreboard yet, and it has not
been run at the top level.

Reliability unit
----------------

The reliability unit (``lmf_rel_top``) takes every context fault of the block, queues the faulted
contexts in arrival order and kills them one at a time through the kill handshake. It also keeps the
per-source fault counters, the 32-entry error log and one job watchdog per context, and it charges
uncorrectable words found by the patrol scrubber to the owning context when the page belongs to a
committed version. The counters and the log are read through the register bus at 0x0100 to 0x01FF,
laid out as in the interface specification (Error log and fault counters).

Every fault input is registered before it acts, so a report seen at the ports in cycle t is acted on
in cycle t+1. We call t the report cycle throughout this note.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``lmf_rel_top``
     - input registers, cycle count, source mapping, counter increments, register decode and read data
   * - ``lmf_rel_kill``
     - per-context down, queued and killed flags, age matrix, kill handshake
   * - ``lmf_rel_wdog``
     - 16 watchdog counters and the hand-off of expiries to the log
   * - ``lmf_rel_scrub``
     - owner lookups for scrubber reports
   * - ``lmf_rel_log``
     - seven intake queues, oldest-first merge, the log FIFO and ``OVERFLOW``
   * - ``lmf_rel_count``
     - 13 saturating counters
   * - ``lmf_rel_defs.vh``
     - log entry layout, stream order, acknowledge bit order, completion tap order

Ports
~~~~~

Widths in capitals are the ``LMF_`` macros of the shared include. The unit has no parameters.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous reset
   * - ``reg_wr_valid``, ``reg_rd_valid``
     - in
     - 1
     - register bus strobes
   * - ``reg_addr``
     - in
     - ``AXIL_ADDR_W``
     - byte address
   * - ``reg_wdata``
     - in
     - 32
     - write data
   * - ``reg_rdata``
     - out
     - 32
     - read data one cycle after ``reg_rd_valid``, zero otherwise (host ``rel_reg_rdata``)
   * - ``rel_fatal``
     - out
     - 1
     - level, a fatal error was reported since reset (host ``rel_fatal``)
   * - ``job_active``
     - in
     - ``CTXS``
     - from the context manager
   * - ``wdog_budget``
     - in
     - ``CTXS`` x 32
     - from the context manager
   * - ``ctx_flt_valid``, ``ctx_flt_ctx``, ``ctx_flt_code``, ``ctx_flt_info``
     - in
     - 1, ``CTX_W``, ``FAULT_W``, 32
     - ``flt_*`` of ``lmf_ctx_top``, host aborts included
   * - ``cmd_fault_valid``, ``cmd_fault_ctx``, ``cmd_fault_code``, ``cmd_fault_info``
     - in
     - 1, ``CTX_W``, ``FAULT_W``, 32
     - ``cmd_fault_*`` of ``lmf_cmd_top``
   * - ``sb_flt_valid``, ``sb_flt_ctx``, ``sb_flt_code``, ``sb_flt_info``
     - in
     - 1, ``CTX_W``, ``FAULT_W``, 32
     - ``flt_*`` of ``lmf_sb_top``
   * - ``cpl_valid_units``
     - in
     - 6
     - copies of the units' ``cpl_valid`` toward the scoreboard, bit p for port p
   * - ``cpl_status_units``
     - in
     - 6 x ``STATUS_W``
     - copies of ``cpl_status``, port p in bits ``[p*3 +: 3]``
   * - ``mmu_flt_valid``, ``mmu_flt_ctx``, ``mmu_flt_code``, ``mmu_flt_info``
     - in
     - 1, ``CTX_W``, ``FAULT_W``, 32
     - ``flt_*`` of ``lmf_mmu_top``
   * - ``mmu_fatal``
     - in
     - 1
     - ``fatal`` of ``lmf_mmu_top``
   * - ``own_req_valid``, ``own_req_page``
     - out
     - 1, ``PAGE_W``
     - owner lookup toward the memory manager
   * - ``own_rsp_valid``, ``own_rsp_ctx``, ``own_rsp_committed``, ``own_rsp_owned``
     - in
     - 1, ``CTX_W``, 1, 1
     - owner lookup answer, in order
   * - ``spm_evt_corrected``
     - in
     - 1
     - from the scratchpad
   * - ``scrub_err_valid``, ``scrub_err_page``
     - in
     - 1, ``PAGE_W``
     - from the scratchpad
   * - ``kill_valid``, ``kill_ctx``, ``kill_code``
     - out
     - 1, ``CTX_W``, ``FAULT_W``
     - kill broadcast to every unit
   * - ``kill_ack_units``
     - in
     - 10
     - one acknowledge per unit, order below
   * - ``kill_done``
     - out
     - 1
     - pulse to the context manager, with ``kill_ctx`` still naming the context
   * - ``fault_wait``
     - out
     - ``CTXS``
     - to the context manager, bit c high while context c is queued or being killed

The completion taps use the scoreboard port order, and the acknowledges a fixed unit order. Both are
macros of ``lmf_rel_defs.vh`` (``LMF_REL_CPL_*`` and ``LMF_REL_KU_*``, with
``LMF_REL_KILL_UNITS`` = 10).

.. list-table::
   :header-rows: 1

   * - bit
     - ``cpl_*_units``
     - ``kill_ack_units``
   * - 0
     - MAU
     - context manager
   * - 1
     - NTT
     - command expander
   * - 2
     - permutation
     - scoreboard
   * - 3
     - scaling
     - memory manager
   * - 4
     - DMA
     - DMA
   * - 5
     - key streamer
     - key streamer
   * - 6 to 9
     -
     - MAU, NTT, permutation, scaling

Kill sequence
~~~~~~~~~~~~~

A context is down from its first queued fault until the unit sees a ``FAULT_CLEAR`` write for it in
or after the cycle of its ``kill_done``. The unit decodes that write from the register bus itself
(offset 0x54 of the context block, bit 0). The rules are:

- A fault of a context that is not down queues the context with the fault's code, and the context is
  down from the next cycle on.
- A fault of a context that is down, whether queued, being killed or killed and not yet cleared, is
  logged and counted and nothing else. This matches the interface rule for a second fault in KILL or
  FAULTED.
- Faults of one context reported in one cycle queue it once, with the code of the first report in the
  order context manager, expander, scoreboard, memory manager, scrubber, watchdog.
- Queued contexts are killed in report order. Contexts queued in the same cycle go lowest number
  first.

The order is kept by a 16 x 16 age matrix, so any number of contexts can be queued in one cycle and
the queue never overflows.

The handshake runs as follows:

1. With no kill running, the oldest queued context is taken. ``kill_valid``, ``kill_ctx`` and
   ``kill_code`` rise in the cycle after, that is three cycles after the report when nothing older
   waits, and stay stable during the kill.
2. The unit registers ``kill_ack_units`` every cycle. An acknowledge counts only when it was sampled
   with ``kill_valid`` high, and all ten bits must be high in the same cycle.
3. Two cycles after the first such cycle, ``kill_valid`` is low and ``kill_done`` is high for one
   cycle. ``kill_ctx`` keeps its value until the next kill.
4. The next kill can start in the cycle after ``kill_done``, so ``kill_valid`` is always low for at
   least one cycle between two kills.

With every acknowledge already high, a fault reaches ``kill_done`` five cycles after it is reported.
A kill takes as long as the slowest unit's acknowledge, and the kills of several contexts are served
one after the other, so the last of 16 contexts faulted together waits for 15 full kills. No unit's
acknowledge waits for memory, because the DMA and the streamer leave the context's bursts to drain
after the kill, so a kill lasts as long as the slowest unit takes to stop its operation and the
memory manager takes to release the context's pages.

``fault_wait[c]`` is high from the second cycle after the report that queues context c, and low
again from the cycle of its ``kill_done``, that is while ``down`` is set and the kill has not
ended. The context
manager stops the context with it, so a fault that waits behind other kills still reaches its own
job first.

A ``FAULT_CLEAR`` before ``kill_done`` is ignored by the unit, as it is by the context manager. A
clear written after ``kill_done`` but before the context manager has written the fault record
releases the context here while the context manager ignores it. A later fault then starts one more
kill, which the context manager acknowledges at once without a second record.

Watchdogs
~~~~~~~~~

Let A be the first cycle of a run of cycles in which ``job_active[c]`` is high, and B the value of
``wdog_budget[c]`` in cycle A+1. If B is not zero and ``job_active[c]`` is high in every cycle from A
to A+B-1, the watchdog of context c expires in cycle A+B. The expiry is handled as a fault of c
reported in cycle A+B with ``LMF_FAULT_WATCHDOG``, and is logged with source ``LMF_SRC_REL``, info zero
and time A+B. A watchdog expires at most once per run, and a budget of zero disables it. The count
runs whatever the halt bits are, because only ``job_active`` is looked at.

After an expiry the counter register holds the expiry cycle until the log has taken the entry, which
saves a time register per context. It cannot restart before then, because a new run needs a kill and
a fault clear first (a bound checker asserts it).

Scrubber errors
~~~~~~~~~~~~~~~

Every ``scrub_err_valid`` counts one event on ``LMF_SRC_SPM``. In the next cycle the unit asks the
memory manager for the page's owner with ``own_req_valid``, one lookup per report and with no ready.
Answers must come back in order within three cycles (``lmf_mmu_top`` answers after two). When
``own_rsp_owned`` and ``own_rsp_committed`` are both high, context ``own_rsp_ctx`` is faulted with
``LMF_FAULT_UNCORR`` as if the fault had been reported in the cycle of the answer. The entry is logged
with source ``LMF_SRC_SPM``, the page number as info and the ``scrub_err_valid`` cycle as time. Free
pages and pages of versions still being written are only counted.

Error log
~~~~~~~~~

An entry holds the source, context, fault code, fatal flag, info and time stamp. The time stamp is a
32-bit count of cycles since reset, zero in the first cycle after reset, taken in the report cycle.

.. list-table::
   :header-rows: 1

   * - report
     - source in the log
     - counter
   * - ``ctx_flt`` with ``LMF_FAULT_ABORT``
     - ``LMF_SRC_HOST``
     - none
   * - any other ``ctx_flt``
     - ``LMF_SRC_CTX``
     - ``LMF_SRC_CTX``
   * - ``cmd_fault``
     - ``LMF_SRC_CMD``
     - ``LMF_SRC_CMD``
   * - ``sb_flt``, cause completion (``flt_info[21:20]`` = 0)
     - ``LMF_SRC_KEY`` for ``LMF_FAULT_TWIDDLE``, otherwise the unit of the opcode in
       ``flt_info[15:12]`` (MAU, NTT, permutation, scaling, DMA, key), else ``LMF_SRC_SB``
     - none, completions are counted from the taps
   * - ``sb_flt``, cause binding (1)
     - ``LMF_SRC_MMU``
     - ``LMF_SRC_MMU``
   * - ``sb_flt``, cause quota rule (2)
     - ``LMF_SRC_SB``
     - ``LMF_SRC_SB``
   * - ``mmu_flt``
     - ``LMF_SRC_MMU``
     - ``LMF_SRC_MMU``
   * - first rise of ``mmu_fatal``
     - ``LMF_SRC_MMU``, fatal bit set, context 0, ``LMF_FAULT_CTRL_ECC``, info 0
     - ``LMF_SRC_MMU``
   * - scrubber report on a committed page
     - ``LMF_SRC_SPM``
     - ``LMF_SRC_SPM``, as every scrubber report
   * - watchdog expiry
     - ``LMF_SRC_REL``
     - ``LMF_SRC_REL``

Each of the seven report streams has an intake queue of four entries in front of the log (one for the
fatal report). The log takes one entry per cycle, always the one whose intake cycle is oldest, with
ties in the order of the table above. The intake cycle is the report cycle, the answer cycle for a
scrubber fault and the expiry cycle for a watchdog. Watchdog expiries of one cycle are logged lowest
context first. The merge compares the low 8 bits of the intake cycle by age, which is exact because no
entry waits anywhere near 256 cycles.

An entry is written to the log at the end of cycle t+3 when nothing older waits, and can be read from
cycle t+4. It is dropped, and ``OVERFLOW`` set, in two cases:

- the log holds 32 entries in the cycle the entry is written (a pop in that same cycle does not make
  room for it);
- its intake queue is full when it is reported.

Dropped entries are still counted and still kill their context. The watchdog never drops, because it
keeps expired contexts in a pending set until its queue has room. ``OVERFLOW`` stays set when a drop
and the clear meet in one cycle.

The ``mmu_fatal`` input raises ``rel_fatal`` two cycles after its first rise, and ``rel_fatal`` stays
high until reset.

Fault counters
~~~~~~~~~~~~~~

Besides the reports in the table above, the counters take these events:

- ``LMF_SRC_SPM``, every cycle with ``spm_evt_corrected``;
- ``LMF_SRC_MAU`` to ``LMF_SRC_SCALE``, every completion of that unit with ``ST_RESIDUE``;
- ``LMF_SRC_DMA``, every data burst answered with an error (``bus_err`` of the data DMA);
- ``LMF_SRC_KEY``, every key burst answered with an error (``bus_err`` of the streamer), every key
  streamer completion with ``ST_RESIDUE``, every NTT completion with ``ST_TWIDDLE``, and every
  twiddle table burst answered with an error (``twid_bus_err`` of the streamer).

The bus error pulses count bursts, not operations. A read burst counts once, at its last beat, if
any of its beats carried SLVERR or DECERR. A write burst counts at its write response. Bursts of
killed operations count too, although their data is discarded, because the counter charges the
bus. A chunk that crosses a 4 KB boundary is two bursts and can count twice. Completions with
``ST_BUSERR`` are not counted.

We count residue failures from the completions rather than from the scoreboard. Its ``evt_retry``
pulse does not say which unit failed, and its fault report covers only the second failure, so neither
``evt_retry`` nor ``evt_retire_clean`` is used. A twiddle word found uncorrectable by the NTT unit
comes back as ``ST_TWIDDLE`` on the NTT port and counts as a streamer buffer word, like an
uncorrectable key word. An error response on a twiddle fill also ends every NTT operation bound to
the fill with ``ST_BUSERR``. Those completions are not counted, so that one burst counts once however
many operations are bound to the fill. The streamer reports the burst itself. A
write-port check failure of the DMA has no counter.

An event reported in cycle t is added at the end of cycle t+2, so a read sampled in cycle t+3
includes it. A counter write in cycle w sets the counter to the events reported in cycle w-2, which
clears everything reported up to w-3 and keeps the rest. Counters stop at 0xFFFFFFFF.

Register bus
~~~~~~~~~~~~

Reads are served from 0x0100 to 0x01FF with data one cycle after ``reg_rd_valid``, and zero for
unused addresses and other ranges. Writes take effect at the end of the ``reg_wr_valid`` cycle, so a
read in the next cycle sees them. Reads have no side effects. ``ERRLOG_POP`` with nothing held is
ignored, and bit 31 with bit 0 both clear ``OVERFLOW`` and pop.

Reset
~~~~~

``rst_n`` clears the log, ``OVERFLOW``, the counters, the cycle count, every down flag and the queue,
every watchdog and ``rel_fatal``. A kill in progress is abandoned without ``kill_done``, since every
other unit is reset with it. While ``rst_n`` is low, ``kill_valid``, ``kill_done``,
``own_req_valid``, ``rel_fatal`` and ``reg_rdata`` are low from the first cycle. A register access in
the first cycle after reset is served. Owner answers for lookups sent before the reset are not
expected, because the memory manager is reset too.

Timing
~~~~~~

We synthesized ``rel.f`` with the unit synthesis flow (ASAP7 RVT slow corner, 2,500 ps clock, 500 ps
input and output delays).

.. list-table::
   :header-rows: 1

   * - setup slack
     - cells
     - flip-flops
     - cell area
   * - 1,189 ps
     - 34,274
     - 6,376
     - 4,901 um2

The worst path runs from the ``wdog_budget`` input through the budget compare of the watchdog that
starts in that cycle. Most of the flip-flops hold the 32 log entries and the 25 intake slots. The hold
report shows 14 ps violations on input-to-register paths with the ideal clock, which layout fixes.

Verification
~~~~~~~~~~~~

The test ``dv/unit/rel`` drives the unit from models of the reporting units, of the owner lookup
(answers in order after two cycles from a page table) and of the ten acknowledges (random delay of 0
to 60 cycles per unit and kill, a unit dropping its acknowledge again in 20 % of kills, and
acknowledges left high for a cycle after the kill). A reference model in the testbench, written from
this note, checks in every cycle that each kill starts, holds and ends on the cycle given above with
the right context and code, that ``fault_wait`` follows the rule above, and checks every register
read against the expected log and counters.
The bound checkers ``lmf_rel_top_chk`` (handshake, one kill per clear, owner lookups, read data,
reset), ``lmf_rel_kill_chk`` (queue invariants, progress), ``lmf_rel_wdog_chk`` and ``lmf_fifo_chk``
run under Verilator.

.. list-table::
   :header-rows: 1

   * - simulator
     - result
     - kills
     - register reads checked
     - time
   * - Verilator 5.052
     - pass
     - 464
     - 1,433
     - 26 s build, under 1 s run
   * - Icarus 13
     - pass
     - 459
     - 1,375
     - 8 s

The test runs these phases:

- eleven faults from four sources for nine contexts in four cycles, with two faults of one context
  in one cycle, a fault of a context under kill, a fault of a queued context, clears written too early,
  and faults before and after a clear;
- watchdogs that expire (budget 1, two contexts in one cycle, a job ending exactly at its budget) and
  that do not (job ending one cycle early, budget zero, a budget changed after admission);
- scrubber reports in consecutive cycles on committed, uncommitted and free pages;
- every completion status on every tap, ``ST_TWIDDLE`` on the NTT tap alone and beside a key
  streamer event in one cycle, scoreboard faults of each unit kind, an abort and a fatal report,
  counter saturation from a deposited value, a counter clear among events of nearby cycles,
  log overflow with 41 entries, and four streams reporting every cycle for 12 cycles (26 of 48
  entries kept, compared as an ordered subsequence);
- 9,000 cycles of random faults, clears, jobs, scrubber reports and completions in six rounds, each
  drained and compared through the registers;
- a reset during a kill with a register read in the first cycle after it, then a new kill.

From report to ``kill_done``, faults took 5 cycles when no earlier kill or acknowledge was waited
for, and at most 315 cycles (Icarus) and 307 cycles (Verilator) in the random test.

The following are not covered:

- more than four watchdog expiries waiting for the log at once, which are then logged in context
  order rather than expiry order;
- the unit against the real context manager and units, which is left to the top-level tests;
- formal proofs and coverage, which were not run.
