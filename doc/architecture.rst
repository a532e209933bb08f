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
   through the ring slots of the data DMA into a per-context queue.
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
7. A unit completes with a status. A first ``ST_RESIDUE`` reissues the entry in place. Any other status
   retires it. A clean retire commits the destination version to its handle.
8. JOB_END retires when every older entry of its context has retired. The context manager then unmaps the
   context's handles, returns the reservation, and writes the completion record.

Binding at dispatch
-------------------

The plan bound sources at issue and needed a write-after-read wait so that a younger writer could not be
granted before an older reader had taken its version. We bind at dispatch instead. Dispatch is in program
order and one micro-operation per cycle, so one binding port serves it, and the three issue ports need no
memory-manager access except the reservation check. A reader's reference then exists before any younger
writer of its handle is even dispatched, so write-after-read needs no wait at all. FREE is bound as a
writer whose new version is empty. Its retire unmaps the handle, and the old version lives on while any
older reader still references it.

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

The reliability unit sequences a context kill: the context stops fetching, the expander and scoreboard
drop its queued work, every unit stops the context's operation at its next row and acknowledges, the DMA
and streamer let the context's bursts drain (write responses included) with read data discarded, and the
memory manager returns the context's pages a block of 8 per cycle. The completion record with the fault
code is written only after every burst of the context has drained, so no late write of a dead job can
land in a buffer the host has handed on.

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

At 256 lanes the latency from the last read of a group to its last write is about 45 cycles:
3 of scratchpad read, 2 of gather, 9 of twiddle multiplier, 7 more chunks, 22 of butterflies and
2 of write buffer. A 65,536-point forward transform takes ``8 x 512`` cycles of passes plus that
fill, the translation of the first step, the header read and one lane-vector load, plus the table
fill when the slot is cold.

.. list-table:: Measured, 65,536-point forward transform at 256 lanes, issue to completion
   :header-rows: 1

   * - case
     - cycles
     - target
   * - table already in its slot
     - 4,238
     - 4,800
   * - cold slot, fill of 400 to 512 cycles (467 in this run)
     - 4,705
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
and every butterfly checks its residues, and the write port rechecks every row. Twiddle words get
their residues when they are read from the slot. Poison is carried per word: a butterfly with a
poisoned input poisons both outputs.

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
   * - ``out_err`` of a multiplier or butterfly, ``spm_wr_err``, ``tw_rd_uncorr``
     - ``ST_RESIDUE``
   * - none of these
     - ``ST_CLEAN``

When several apply, the status highest in the table wins. After ``tw_rd_uncorr`` the unit stops
reading the slot and ends the operation at its next group, as for a kill, but completes it with
``ST_RESIDUE``. A degree that the lane count cannot hold completes at once with ``ST_UNCORR``.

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
       forced residue failure and retry; uncorrectable twiddle beat, error fill, write-port
       recheck failure, poisoned input
     - Verilator; Icarus runs a short list (one forward, a round trip, a kill, a retry)
   * - ``ntt_large``
     - 16
     - 8,192 to 32,768 points forward, inverse and round trip, products up to 16,384 points
     - Verilator
   * - ``ntt_target``
     - 256
     - 65,536 points forward cold and prefetched against 4,800 cycles, result checked, then
       the inverse back to the input
     - Verilator
