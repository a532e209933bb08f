Interface specification
=======================

Lomami-FHE is seen by software as one AXI4-Lite register slave, two AXI4 masters into host memory and one
interrupt line. Software owns 16 job contexts. For each context it keeps a descriptor ring and a
completion ring in host memory and programs their addresses, a page quota, a watchdog budget and two host
address windows through the registers. It then writes jobs into the descriptor ring and rings the
context's doorbell. The block fetches the descriptors, runs the jobs and writes one 64-byte completion
record per job.

Everything here is what a testbench sees at the ports of ``lmf_top``, in host memory and in the
registers. Numbers are decimal unless written in hexadecimal (``0x``). Bit ranges are written
``[high:low]``. Host memory is little-endian, and a 64-byte beat is read as sixteen 32-bit words, word 0 at
the lowest address. Reserved bits read as zero and must be written as zero. The block ignores them.

Ports
-----

``lmf_top`` has one clock and one synchronous active-low reset. All ports are synchronous to ``clk``. The
reset column gives the value driven from the first clock edge at which ``rst_n`` is low until reset
ends, and the valid and ready outputs take it as soon as ``rst_n`` falls. In the first cycle after
reset the AXI4-Lite slave's ``awready``, ``wready`` and ``arready`` are high, and no valid output is
high.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - reset
     - meaning
   * - ``clk``
     - in
     - 1
     -
     - clock, 400 MHz target
   * - ``rst_n``
     - in
     - 1
     -
     - synchronous reset, active low
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - ``awready`` 0
     - register write address handshake
   * - ``s_axil_awaddr``
     - in
     - 16
     -
     - byte address
   * - ``s_axil_awprot``
     - in
     - 3
     -
     - ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - ``wready`` 0
     - register write data handshake
   * - ``s_axil_wdata``
     - in
     - 32
     -
     - write data
   * - ``s_axil_wstrb``
     - in
     - 4
     -
     - ignored, every write writes the whole register
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - ``bvalid`` 0
     - write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - 0
     - always OKAY
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - ``arready`` 0
     - register read address handshake
   * - ``s_axil_araddr``
     - in
     - 16
     -
     - byte address
   * - ``s_axil_arprot``
     - in
     - 3
     -
     - ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - ``rvalid`` 0
     - read data handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - 0
     - read data
   * - ``s_axil_rresp``
     - out
     - 2
     - 0
     - always OKAY
   * - ``m_axi_data_aw*``
     - out, ``awready`` in
     - see below
     - ``awvalid`` 0
     - write address: ``awid`` 6, ``awaddr`` 48, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2,
       ``awcache`` 4, ``awprot`` 3
   * - ``m_axi_data_w*``
     - out, ``wready`` in
     - see below
     - ``wvalid`` 0
     - write data: ``wdata`` 512, ``wstrb`` 64, ``wlast`` 1
   * - ``m_axi_data_b*``
     - in, ``bready`` out
     - see below
     - ``bready`` 0
     - write response: ``bid`` 6, ``bresp`` 2
   * - ``m_axi_data_ar*``
     - out, ``arready`` in
     - see below
     - ``arvalid`` 0
     - read address: ``arid`` 6, ``araddr`` 48, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2,
       ``arcache`` 4, ``arprot`` 3
   * - ``m_axi_data_r*``
     - in, ``rready`` out
     - see below
     - ``rready`` 0
     - read data: ``rid`` 6, ``rdata`` 512, ``rresp`` 2, ``rlast`` 1
   * - ``m_axi_key_ar*``
     - out, ``arready`` in
     - as the data master
     - ``arvalid`` 0
     - read address of the key master
   * - ``m_axi_key_r*``
     - in, ``rready`` out
     - as the data master
     - ``rready`` 0
     - read data of the key master
   * - ``irq``
     - out
     - 1
     - 0
     - level, high while an enabled interrupt bit is set

The address, ID, length, size, burst, cache and protection fields of the two masters, and their
``wdata``, ``wstrb`` and ``wlast``, are undefined while the valid of their channel is low, in reset
too.

.. list-table::
   :header-rows: 1

   * - parameter
     - full size
     - meaning
   * - ``LANES``
     - 256
     - words per scratchpad row, a power of two
   * - ``PAGES``
     - 2048
     - scratchpad pages of 4 rows, a power of two
   * - ``MAU_EXTRA_STAGES``
     - 0
     - output registers added to every arithmetic unit lane, for test builds only

Reduced values are used for layout runs and in simulation. At full size a page is 4 KB and the scratchpad
is 8 MB. The smallest lane count is 16, because the DMA unit moves a scratchpad row as whole 64-byte
beats (``LANES/16`` beats per row). ``PAGES`` must be a multiple of 8, because free pages are kept in
eight interleaved lists and page lists are built of 8-page blocks. ``MAU_EXTRA_STAGES`` changes no
function or port. It only lengthens the arithmetic unit's lane pipeline by that many cycles.

AXI masters
~~~~~~~~~~~

Both masters issue only INCR bursts of 64-byte beats (``axsize`` 6, ``axburst`` 1) with ``axlen`` at most
15, ``axcache`` 3 and ``axprot`` 0. A burst never crosses a 4 KB boundary. Write strobes are all ones.

- The data master keeps at most 32 data bursts in flight on IDs 0 to 31. Ring traffic has IDs of its
  own, one burst at a time on each. Context c fetches descriptors on read ID ``32 + c`` and parameter
  blocks on read ID ``48 + c``, and writes its completion records on write ID ``32 + c``. A ring burst
  that memory holds therefore never delays another context's ring traffic.
- The key master is read only and keeps at most 32 bursts in flight on IDs 0 to 31.
- Read data of different IDs may return in any order and interleaved. Both masters accept read data and
  write responses at any time after they issue the address.
- An SLVERR or DECERR response is charged to the context that owns the burst.

Reset
-----

``rst_n`` resets the whole block and is also the reset of the AXI4-Lite link and of both AXI4 links. The
interconnect and the memory behind the masters must be reset with the block, because an outstanding
transaction does not survive a reset. While ``rst_n`` is low no port accepts a transfer (every ready output
is low) and no valid output is high.

- Register access works in the first cycle after reset. An AXI4-Lite address presented in that cycle is
  accepted in it.
- Every register takes its reset value, every context is IDLE with an empty ring, and the interrupt
  status is clear.
- After reset the block zeroes the scratchpad. ``STATUS.INIT_DONE`` rises when this is done, which takes
  ``PAGES`` cycles plus a few. Doorbells and descriptor fetches work before that, but no job is admitted
  until ``INIT_DONE`` is set.
- The memory manager clears its handle table alongside, in 256 cycles, so at 256 pages and more it
  is ready before ``INIT_DONE`` rises. Below 256 pages admission waits for it too, up to 256
  cycles after reset.
- A doorbell written once ``INIT_DONE`` is set waits for nothing left over from the reset, whether
  the reset came at power-up or in mid-traffic. Its job goes through descriptor fetch, admission,
  parameter fetch and expansion as any later job does (see Jobs).
- A register access that is in progress when reset is asserted is lost. The AXI4-Lite master is reset
  with the block and does not expect its response.

To stop the block without a reset, software halts every context and waits for the idle status (see
Halt and idle).

Register map
------------

Registers are 32 bits wide at 4-byte aligned addresses. Address bits [1:0] are ignored. A read of an
unused address returns zero, and a write to one or to a read-only register is ignored. Every access gets
an OKAY response. Reads have no side effects. A read and a write presented in the same cycle are
performed in either order, so software that needs an order waits for the first response.

.. list-table::
   :header-rows: 1

   * - range
     - contents
   * - 0x0000 to 0x00FF
     - global control and status
   * - 0x0100 to 0x01FF
     - error log and fault counters
   * - 0x0200 to 0x02FF
     - twiddle tag control
   * - 0x1000 + 0x100 * c
     - context c, for c from 0 to 15
   * - 0x8000 to 0xFFFF
     - sequence store window, 8,192 words

Access types are RO (read only), RW, WO (write only, reads return zero) and W1C (write one to clear).

Each range is decoded by the unit that owns its state: the host interface the global registers, the
reliability unit the error log and fault counters, the key and twiddle streamer ``TW_INVAL``, the
context manager the context blocks and the expander the sequence store window.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4C4D4601
     - block identifier and version 1
   * - 0x0004
     - ``STATUS``
     - RO
     - 0
     - [0] ``INIT_DONE``, [1] ``IDLE``, [2] ``FATAL``
   * - 0x0008
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [15:0] ``DONE`` per context, [31:16] ``FAULT`` per context
   * - 0x000C
     - ``IRQ_MASK``
     - RW
     - 0
     - same layout, 1 enables the bit onto ``irq``
   * - 0x0010
     - ``IRQ_CTRL``
     - RW
     - 0
     - [0] ``FATAL_EN``, 1 lets ``STATUS.FATAL`` raise ``irq``
   * - 0x0014
     - ``HALT``
     - RW
     - 0
     - [15:0] halt bit per context
   * - 0x0200
     - ``TW_INVAL``
     - WO
     -
     - writing 1 to bit 0 clears every twiddle slot tag

``STATUS.IDLE`` is 1 while no burst is outstanding on either master, no write burst is open and no ring
request is waiting to be issued. ``STATUS.FATAL`` is set by an uncorrectable error in a shared control
structure and stays set until reset. While it is set no job is admitted.

A ``TW_INVAL`` write makes the next request for every table refetch it. Software uses it after rewriting
a table in host memory. A slot being filled when the write arrives finishes its fill and is then marked
invalid, so the old contents are never used by a later request.

Error log and fault counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The error log keeps the oldest 32 events. Every context fault, whatever its source, and every fatal
error adds one entry. When the log is full, new events are dropped and ``OVERFLOW`` is set.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0100
     - ``ERRLOG_STATUS``
     - RO
     - 0
     - [5:0] entries held, [31] ``OVERFLOW``
   * - 0x0104
     - ``ERRLOG_ENTRY``
     - RO
     - 0
     - oldest entry: [3:0] source, [11:8] context, [23:16] fault code, [30] fatal, [31] valid
   * - 0x0108
     - ``ERRLOG_INFO``
     - RO
     - 0
     - detail of the oldest entry (address bits, page or slot)
   * - 0x010C
     - ``ERRLOG_TIME``
     - RO
     - 0
     - low 32 bits of the cycle count at the event
   * - 0x0110
     - ``ERRLOG_POP``
     - WO
     -
     - [0] removes the oldest entry, [31] clears ``OVERFLOW``
   * - 0x0140 + 4 * s
     - ``FAULT_COUNT[s]``
     - RW
     - 0
     - events of source s, saturating at 0xFFFFFFFF, any write clears it

The source index s is one of the ``LMF_SRC_*`` codes.

.. list-table::
   :header-rows: 1

   * - s
     - source
     - counted events
   * - 0
     - host interface
     - none at present
   * - 1
     - context manager
     - ring fetch and record error responses, bad JOB_BEGIN, bad parameter block
   * - 2
     - command expander
     - unknown opcode, handle out of range, degree or prime mismatch, window violation
   * - 3
     - scoreboard
     - under-declared peak
   * - 4
     - memory manager
     - control RAM single and double errors, binding mismatches
   * - 5
     - scratchpad
     - corrected words (one per cycle with a correction), uncorrectable words found by the scrubber
   * - 6
     - data DMA
     - data bursts answered with SLVERR or DECERR
   * - 7
     - key and twiddle streamer
     - key and twiddle bursts answered with SLVERR or DECERR, uncorrectable buffer words, key load
       write-port check failures
   * - 8 to 11
     - MAU, NTT, permutation, scaling
     - residue and write-port check failures, first and second
   * - 12
     - reliability unit
     - watchdog expiries

Sources 6 and 7 count one per burst answered with an error, not one per operation. A read burst
counts once, whatever number of its beats carried the error, and a write burst counts by its write
response. Bursts of a killed context count as well, although their data is discarded. Ring bursts
(descriptors, parameter blocks, records) count on source 1. A load chunk that crosses a 4 KB
boundary is two bursts. An operation with two failed bursts therefore adds two counts, and its
context still faults once with one error log entry.

A host abort is logged with source 0 and counted by no counter. A descriptor outside a job or a
JOB_BEGIN inside one is logged and counted as source 1, like a bad JOB_BEGIN, and a source handle
with no version (``LMF_FAULT_UNMAPPED``) as source 4, like a binding mismatch. ``ERRLOG_INFO`` of
these entries is undefined.

Context registers
~~~~~~~~~~~~~~~~~

Context c has its block at ``0x1000 + 0x100 * c``. Offsets are within that block. Host addresses are 48
bits, split into a low and a high register. Ring and window registers of 64-byte or 1 KB granularity read
back zero in their low bits.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - ``RING_BASE_LO``
     - RW
     - 0
     - [31:10] descriptor ring address bits [31:10], the ring is 1 KB aligned
   * - 0x04
     - ``RING_BASE_HI``
     - RW
     - 0
     - [15:0] address bits [47:32]
   * - 0x08
     - ``RING_SIZE``
     - RW
     - 4
     - [4:0] log2 of the entry count, 4 to 16
   * - 0x0C
     - ``RING_TAIL``
     - RW
     - 0
     - [15:0] doorbell: index of the slot after the last valid descriptor
   * - 0x10
     - ``RING_HEAD``
     - RO
     - 0
     - [15:0] index of the next descriptor the block will read
   * - 0x14
     - ``CPL_BASE_LO``
     - RW
     - 0
     - [31:6] completion ring address bits [31:6]
   * - 0x18
     - ``CPL_BASE_HI``
     - RW
     - 0
     - [15:0] address bits [47:32]
   * - 0x1C
     - ``CPL_SIZE``
     - RW
     - 4
     - [4:0] log2 of the entry count, 4 to 16
   * - 0x20
     - ``CPL_INDEX``
     - RO
     - 0x10000
     - [15:0] slot of the next record, [16] phase of the next record
   * - 0x24
     - ``CPL_HEAD``
     - RW
     - 0
     - [15:0] slot of the next record software will read
   * - 0x28
     - ``QUOTA``
     - RW
     - 0
     - [11:0] page quota
   * - 0x2C
     - ``WDOG_BUDGET``
     - RW
     - 0
     - watchdog budget in cycles, 0 disables the watchdog
   * - 0x30
     - ``RD_WIN_BASE_LO``
     - RW
     - 0
     - [31:6] read window base bits [31:6]
   * - 0x34
     - ``RD_WIN_BASE_HI``
     - RW
     - 0
     - [15:0] bits [47:32]
   * - 0x38
     - ``RD_WIN_LIMIT_LO``
     - RW
     - 0
     - [31:6] read window limit bits [31:6]
   * - 0x3C
     - ``RD_WIN_LIMIT_HI``
     - RW
     - 0
     - [15:0] bits [47:32]
   * - 0x40 to 0x4C
     - ``WR_WIN_*``
     - RW
     - 0
     - write window, same layout as the read window
   * - 0x50
     - ``ABORT``
     - WO
     -
     - writing 1 to bit 0 aborts the context
   * - 0x54
     - ``FAULT_CLEAR``
     - WO
     -
     - writing 1 to bit 0 clears a fault
   * - 0x58
     - ``CTX_STATUS``
     - RO
     - 0
     - [2:0] state, [3] ``HALTED``, [15:8] fault code, [20:16] descriptors held on chip
   * - 0x5C
     - ``JOB_NUMBER``
     - RO
     - 0
     - job number of the last JOB_BEGIN taken

A ``RING_SIZE`` or ``CPL_SIZE`` write outside 4 to 16 is ignored. Ring indices are kept modulo the ring
size, so index bits at and above log2 of the size are dropped on a write and read as zero.

The ring and completion ring registers (``RING_BASE_*``, ``RING_SIZE``, ``CPL_BASE_*``, ``CPL_SIZE``) can
be written only while the context is stopped, that is in state FAULTED, or in state IDLE with
``RING_HEAD`` equal to ``RING_TAIL``, no descriptor held on chip and no fetch in flight. A write at any
other time is ignored. A ``RING_SIZE`` write sets ``RING_HEAD`` and ``RING_TAIL`` to zero. A ``CPL_SIZE``
write sets ``CPL_INDEX`` to slot 0 with phase 1 and ``CPL_HEAD`` to zero.

``QUOTA``, ``WDOG_BUDGET`` and the windows can be written at any time. Each check uses the value held
when the check is made (see Jobs and Host address windows). ``QUOTA`` must not exceed ``PAGES``, because
a job whose peak is above ``PAGES`` but within the quota waits for admission forever and blocks every
context behind it.

Context states (``CTX_STATUS[2:0]``)

.. list-table::
   :header-rows: 1

   * - value
     - state
     - meaning
   * - 0
     - IDLE
     - no job, the next descriptor must be JOB_BEGIN
   * - 1
     - QUEUED
     - JOB_BEGIN accepted, waiting in the admission queue
   * - 2
     - PARAM
     - admitted, parameter block being fetched
   * - 3
     - RUN
     - descriptors flow to the expander
   * - 4
     - END
     - JOB_END taken, the job is completing
   * - 5
     - KILL
     - a fault or abort is being handled, its record is held
   * - 6
     - FAULTED
     - the fault record has been written, waiting for ``FAULT_CLEAR``
   * - 7
     - SKIP
     - a rejected job's descriptors are being skipped up to its JOB_END

``CTX_STATUS`` fault code holds the code of the context's last fault from the start of its kill until
the fault is cleared, and zero otherwise.

Descriptor rings
----------------

A descriptor ring is ``2^RING_SIZE`` slots of 64 bytes at ``RING_BASE``. Slot i is at
``RING_BASE + 64 * i``. Software writes descriptors into the slots from ``RING_TAIL`` on and then writes
the new ``RING_TAIL``. The ring is empty when ``RING_HEAD`` equals ``RING_TAIL``, so it holds at most
``2^RING_SIZE - 1`` descriptors.

The block reads descriptors from ``RING_HEAD`` up to ``RING_TAIL`` into an on-chip queue of 16 per
context. One fetch per context is in flight at a time. A fetch reads up to 16 descriptors and never
crosses a 16-slot boundary of the ring. ``RING_HEAD`` advances when the last beat of a fetch has arrived,
and from then on software may rewrite the slots before it. A tail write that passes the head is a
software error and makes the block read stale slots.

An error response on a descriptor fetch faults the context with ``LMF_FAULT_RING_BUS``. ``RING_HEAD``
does not advance for that fetch.

Descriptors
-----------

Every descriptor is one 64-byte beat. Word 0 bits [7:0] hold the descriptor opcode. Descriptors of a job
are executed in ring order, except that micro-operations may complete out of order where they do not
depend on each other (see the micro-operation section).

.. list-table::
   :header-rows: 1

   * - opcode
     - name
     - executed by
   * - 0x01
     - ``JOB_BEGIN``
     - context manager
   * - 0x02
     - ``JOB_END``
     - context manager and expander (one ``LMF_OP_JOB_END`` micro-operation)
   * - 0x03
     - ``FENCE``
     - expander directly (``LMF_OP_FENCE``)
   * - 0x04
     - ``FREE``
     - expander directly (``LMF_OP_FREE``)
   * - 0x05
     - ``LOAD``
     - expander directly (``LMF_OP_LOAD``)
   * - 0x06
     - ``STORE``
     - expander directly (``LMF_OP_STORE``)
   * - 0x07
     - ``UOP``
     - expander directly, the raw micro-operation
   * - 0x10
     - ``CMULT``
     - sequence store: ciphertext multiply with relinearization
   * - 0x11
     - ``ROTATE``
     - sequence store: rotation
   * - 0x12
     - ``KEYSWITCH``
     - sequence store: key switching
   * - 0x13
     - ``RESCALE``
     - sequence store: rescale
   * - 0x14
     - ``MOD_RAISE``
     - sequence store: modulus raise
   * - 0x15
     - ``MOD_LOWER``
     - sequence store: modulus lower
   * - 0x16
     - ``CMUX``
     - sequence store: CMUX
   * - 0x17
     - ``EXT_PRODUCT``
     - sequence store: external product
   * - 0x18
     - ``BLIND_ROTATE``
     - sequence store: one blind-rotation step
   * - 0x19
     - ``LWE_KEYSWITCH``
     - sequence store: LWE key switching
   * - 0x1A
     - ``SAMPLE_EXTRACT``
     - sequence store: sample extraction
   * - 0x1B
     - ``PACK``
     - sequence store: LWE-to-RLWE packing

Any other opcode faults the context with ``LMF_FAULT_OPCODE``. So does a JOB_BEGIN inside a job and any
descriptor other than JOB_BEGIN outside one.

JOB_BEGIN and JOB_END
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [7:0]
     - opcode 0x01
   * - 1
     - [31:0]
     - job number, chosen by software and returned in the completion record
   * - 2
     - [11:0]
     - declared peak page count
   * - 4
     - [31:6]
     - parameter block address bits [31:6]
   * - 5
     - [15:0]
     - parameter block address bits [47:32]

The declared peak is the page count of the job run one micro-operation at a time in ring order, counting
each operation's sources, destination and scratch pages.

JOB_END has only its opcode (0x02). It completes when every older micro-operation of the job has
retired.

Micro-operation descriptors
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``UOP``, ``LOAD``, ``STORE``, ``FREE`` and ``FENCE`` share one layout, which carries every field of a
micro-operation except its context and prime constants. The context is the ring's own. ``Q``, ``QINV``
and ``MU`` are attached by the expander from the job's parameter block, by prime index.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
     - micro-operation field
   * - 0
     - [7:0]
     - descriptor opcode
     -
   * - 1
     - [7:0]
     - micro-operation opcode (``UOP`` only)
     - ``OP``
   * - 1
     - [10:8]
     - limbs in each operand run, minus one
     - ``CNT``
   * - 1
     - [20:16]
     - log2 of the degree
     - ``LOGN``
   * - 1
     - [27:24]
     - prime index
     - ``PIDX``
   * - 2
     - [7:0], [15:8], [23:16], [31:24]
     - first handle of the destination, source 0, source 1 and source 2 runs
     - ``DST``, ``SRC0``, ``SRC1``, ``SRC2``
   * - 3
     - [31:0]
     - constant operand in Montgomery form
     - ``CNST``
   * - 4
     - [31:0]
     - immediate
     - ``IMM``
   * - 5
     - [31:0]
     - host byte address bits [31:0]
     - ``ADDR``
   * - 6
     - [15:0]
     - host byte address bits [47:32]
     - ``ADDR``
   * - 7
     - [31:0]
     - host byte distance between limbs of a run
     - ``STRIDE``

For ``LOAD``, ``STORE``, ``FREE`` and ``FENCE`` the expander replaces ``OP`` with ``LMF_OP_LOAD``,
``LMF_OP_STORE``, ``LMF_OP_FREE`` or ``LMF_OP_FENCE`` and ignores word 1 bits [7:0].

- ``LOAD`` fills the handle run ``DST`` to ``DST + CNT`` from ``ADDR``, limb i at ``ADDR + i * STRIDE``.
- ``STORE`` writes the handle run ``SRC0`` to ``SRC0 + CNT`` to host memory the same way.
- ``FREE`` unmaps the handle run ``DST`` to ``DST + CNT``.
- ``FENCE`` has no operands. Younger micro-operations of the context wait until every older one has
  retired.

``ADDR`` and ``STRIDE`` must be multiples of 64. The opcodes and the arithmetic of each micro-operation,
including key loads, are given in the micro-operation section.

Procedure commands
~~~~~~~~~~~~~~~~~~

The twelve procedure commands share one layout. The expander runs the sequence named by ``SEQ`` in the
sequence store directory, with the handle bases, addresses, strides and immediates as its operands.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [7:0]
     - descriptor opcode, 0x10 to 0x1B
   * - 1
     - [15:0]
     - ``SEQ``, sequence number in the sequence store directory
   * - 2
     - [7:0], [15:8], [23:16], [31:24]
     - handle bases 0 to 3
   * - 3
     - [7:0], [15:8], [23:16], [31:24]
     - handle bases 4 to 7
   * - 4, 5
     - [31:0], [15:0]
     - host address 0, bits [31:0] and [47:32]
   * - 6
     - [31:0]
     - stride 0
   * - 7, 8
     - [31:0], [15:0]
     - host address 1, bits [31:0] and [47:32]
   * - 9
     - [31:0]
     - stride 1
   * - 10
     - [31:0]
     - immediate 0
   * - 11
     - [31:0]
     - immediate 1

The meaning of each operand per command, the directory and the sequence format are given in the
sequence store section.


Parameter block
---------------

JOB_BEGIN names a parameter block in host memory. It is 64-byte aligned, lies within one 4 KB page and
holds one header beat followed by one beat per prime.

Beat 0 (header)

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [4:0]
     - log2 N, 10 to 16
   * - 1
     - [4:0]
     - prime count P, 1 to 16
   * - 2
     - [4:0]
     - gadget decomposition base log
   * - 3
     - [4:0]
     - gadget decomposition levels

Beat 1 + i, for prime index i from 0 to P - 1

.. list-table::
   :header-rows: 1

   * - word
     - field
   * - 0
     - q, with 2^20 < q < 2^31 and q = 1 mod 2N
   * - 1
     - -q^-1 mod 2^32
   * - 2, 3
     - floor(2^64 / q), low word first
   * - 4
     - 2^64 mod q
   * - 5
     - N^-1 * 2^32 mod q
   * - 6, 7
     - forward twiddle table address, bits [31:0] and [47:32]
   * - 8, 9
     - inverse twiddle table address, bits [31:0] and [47:32]

The twiddle table format and length for every degree and direction are given in the NTT section.

The context manager fetches the header first and the prime beats after it, and faults the context as
follows.

- The header beat outside the read window, or an address that is not 64-byte aligned:
  ``LMF_FAULT_ADDR``, before any burst.
- The whole block (``64 * (1 + P)`` bytes) outside the read window or across a 4 KB boundary:
  ``LMF_FAULT_ADDR``, before the prime beats are fetched.
- log2 N outside 10 to 16, P outside 1 to 16, or a q outside 2^20 < q < 2^31: ``LMF_FAULT_PARAM``.
- An error response on either fetch: ``LMF_FAULT_RING_BUS``.

The other constants are not checked. A micro-operation whose ``LOGN`` differs from the job's log2 N, or
whose prime index is P or more, faults the context with ``LMF_FAULT_PARAM`` when it is expanded. So does
one whose operand handle was written with another degree or prime. Twiddle table addresses are checked
against the read window when an NTT operation uses them.

Each context has its own parameter slot, so jobs with different degrees and primes can follow each other
at once in one context or across contexts. Software must not rewrite a parameter block or a twiddle table
while a job that names it is live.

Host address windows
--------------------

Each context has a read window and a write window, set only through its registers. A window covers the
bytes from ``BASE`` up to but not including ``LIMIT``. It is empty when ``LIMIT`` is not above ``BASE``,
which is the reset state. A descriptor can never change a window.

Every host address range that a descriptor supplies is checked in full against the windows before any
burst for it is issued. A range that is not wholly inside its window faults the context with
``LMF_FAULT_ADDR``.

.. list-table::
   :header-rows: 1

   * - command
     - window
     - range checked
   * - ``LOAD``, ``KEY_LOAD``
     - read
     - ``ADDR`` to ``ADDR + CNT * STRIDE + 4N``
   * - ``STORE``
     - write
     - ``ADDR`` to ``ADDR + CNT * STRIDE + 4N``
   * - NTT operations
     - read
     - the twiddle table of the prime, its full length
   * - procedure commands
     - per expanded micro-operation, as above
     -
   * - parameter block
     - read
     - header beat, then the whole block

The descriptor ring and the completion ring are set by the host and are not checked.

Jobs
----

A job is the descriptors from a JOB_BEGIN to its JOB_END. A context runs one job at a time.

1. The context takes JOB_BEGIN from its queue. If the declared peak is above ``QUOTA``, the job is
   rejected at once (see Quota rejection). Otherwise the parameter block address is checked and the job
   joins the admission queue.
2. The admission queue holds at most one job per context and serves them in arrival order across
   contexts, with no bypass. The head job is admitted when its peak can be reserved from the free pages
   and ``STATUS.INIT_DONE`` is set. Jobs behind it wait even when their own peak would fit.
3. After admission the parameter block is fetched. The watchdog starts at admission.
4. The job's descriptors then flow to the expander until its JOB_END.
5. When JOB_END retires, the context's handles are unmapped, its pages and reservation return to the
   free pool, and the completion record is written. The handles that the job wrote with operations
   other than FREE are unmapped first, and the pages of their versions return to the pool up to
   eight a cycle. On an idle block the record's write address is presented 24 + B to 26 + B cycles
   after the JOB_END retires, where B adds, over those handles, the larger of 1 and P / 8 for a
   version of P pages: B = H for H one-limb handles at N = 1,024 and 256 lanes, and 8 H at
   N = 65,536. Pages that the job's FREEs and retires are still returning when the JOB_END retires
   go first. Other contexts' retire steps go ahead of the sweep in the release lane, and a sweep
   step goes after at most four of them, so a release lane full of such retires stretches the sweep
   to one handle in five cycles. The job is complete when the record's write response has arrived.
   Only then can the context's next JOB_BEGIN join the admission queue.

On an idle block whose data memory answers every read in 20 cycles, the first read burst of a job's
first LOAD is issued at most 300 cycles after its doorbell. This holds for the first doorbell after a
reset too, once ``STATUS.INIT_DONE`` is set. The time covers the descriptor fetch, admission, the two
reads of the parameter block and the expansion of the LOAD.

Arrival is the cycle in which a checked JOB_BEGIN enters the queue. A context's next JOB_BEGIN is not
checked before its previous job is complete, so a queued follow-up job of a busy context never blocks
another context. Two JOB_BEGINs that arrive in the same cycle are queued in either order.

Quota rejection
~~~~~~~~~~~~~~~

A rejected job writes its completion record at once with status QUOTA and fault code
``LMF_FAULT_QUOTA``, and raises its ``DONE`` interrupt bit. The context then drops the job's descriptors
up to and including its JOB_END (state SKIP) without checking them and is IDLE again. It does not need a
fault clear. A job that declared less than it uses is not rejected but faults with ``LMF_FAULT_QUOTA``
when the oldest unretired micro-operation of the context is a writer whose pages do not fit what is
left of the context's reservation. A writer that does not fit while an older micro-operation of its
context is unretired (a STORE held up by other contexts' STOREs, for example) waits for it and never
causes the fault. A job that declared its peak as the JOB_BEGIN section defines it therefore never
faults with ``LMF_FAULT_QUOTA``.

Watchdog
~~~~~~~~

The watchdog counts cycles from admission until JOB_END retires. When the count reaches ``WDOG_BUDGET``
the context faults with ``LMF_FAULT_WATCHDOG``. The budget is read at admission. A budget of zero
disables the watchdog for that job. The count runs while the context is halted.

Completion records
------------------

The completion ring is ``2^CPL_SIZE`` slots of 64 bytes at ``CPL_BASE``. The block writes a record to
slot ``CPL_INDEX`` only while the slot after it is not ``CPL_HEAD``, so one slot stays empty and a full
ring holds ``2^CPL_SIZE - 1`` records. When the ring is full the record waits until software advances
``CPL_HEAD``. ``CPL_INDEX`` advances, and the phase bit flips each time it wraps to zero, when the
record's write response arrives with OKAY. The new ``CPL_INDEX`` and the interrupt status bit are
both seen from the sixth cycle after the cycle of that response's handshake, and ``irq`` one cycle
later.

Software may read a record once ``CPL_INDEX`` has passed it, or poll the phase bit in word 0, which is 1
on the first pass through the ring after a ``CPL_SIZE`` write and flips on each pass.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [7:0]
     - status: 0 OK, 1 QUOTA, 2 FAULT
   * - 0
     - [15:8]
     - fault code (``LMF_FAULT_*``), zero for OK
   * - 0
     - [19:16]
     - context
   * - 0
     - [31]
     - phase
   * - 1
     - [31:0]
     - job number from JOB_BEGIN
   * - 2
     - [31:0]
     - descriptors taken for the job, JOB_BEGIN and JOB_END included
   * - 3
     - [15:0]
     - ring index after the last descriptor taken
   * - 4
     - [31:0]
     - cycles from admission to JOB_END retire, or to the kill, zero for a job never admitted
   * - 5
     - [11:0]
     - declared peak
   * - 6 to 15
     -
     - zero

Each JOB_BEGIN taken gives exactly one record with status OK, QUOTA or FAULT, and a fault of a context
without a job gives one record with status FAULT. A fault record carries the job number and counts of
the last JOB_BEGIN taken. Records of one context are written in order.

A QUOTA record counts the JOB_BEGIN alone, so word 2 is 1, word 3 is the ring index after the
JOB_BEGIN and word 4 is zero.

A fault record counts the descriptors that the context took for the job until the kill reached it,
and word 3 is the ring index after the last of them. They include the descriptor that faulted, and
can include later ones, because the context goes on taking descriptors while the fault is reported
and a micro-operation can fail long after its descriptor was taken. A descriptor that the context
refuses itself (a JOB_BEGIN inside a job, or another descriptor outside one) is not taken, so word 3
is then its own index.

An error response on a record write is not retried. ``CPL_INDEX`` does not advance, and the context faults
with ``LMF_FAULT_RING_BUS``, unless the failed record was itself a fault record, in which case the context
goes to FAULTED with its ``FAULT`` interrupt bit set.

Interrupt
---------

``IRQ_STATUS.DONE[c]`` is set when an OK or QUOTA record of context c is written, and
``IRQ_STATUS.FAULT[c]`` when a fault record is written or fails. A bit stays set until software writes
one to it. If a set and a clear of one bit meet in one cycle, the bit stays set. ``irq`` is the
registered OR of ``IRQ_STATUS & IRQ_MASK`` and of ``STATUS.FATAL & IRQ_CTRL.FATAL_EN``, so it follows a
change one cycle later.

Halt and idle
-------------

A halt bit stops its context at the next descriptor. From the cycle after ``s_axil_bvalid`` rises for
the ``HALT`` write, and while the bit is set, the context starts no descriptor fetch, passes no
descriptor to the expander, takes no JOB_BEGIN and starts no parameter fetch. A descriptor fetch
started before that cycle is still issued, and on an idle data master its read address is presented
up to 4 cycles after ``s_axil_bvalid`` rises. A fetch in flight completes and its descriptors are
kept. A job in the admission queue keeps its place and can be admitted, but its parameter fetch
waits. Records that become due are still written, and work already passed to the expander runs to
its end.

``CTX_STATUS.HALTED`` is 1 while the halt bit is set and the context has no fetch in flight, no ring
request waiting, no command in the expander, no micro-operation in the scoreboard, no JOB_BEGIN being
checked and no completion or fault sequence under way. Once it is 1 the
context starts no burst until its halt bit is cleared. Clearing the bit resumes the context where it
stopped.

To stop the block without a reset, software sets every halt bit, waits until every context reads
``HALTED``, and then waits for ``STATUS.IDLE``. An abort overrides a halt.

Faults and abort
----------------

A context fault is raised by an error charged to the context (see the ``LMF_FAULT_*`` codes) or by a host
abort. It stops only that context. The others keep running.

1. The context stops fetching and taking descriptors. Its descriptors on chip are dropped.
2. The block drops the context's queued and unissued work and stops its running micro-operations. Bursts
   already issued drain on the bus and their read data is discarded.
3. The context's pages and reservation return to the free pool, within 5,000 cycles of the fault.
4. When every burst of the context has drained, write responses included, the fault record is written
   and ``IRQ_STATUS.FAULT[c]`` is set. The context is then FAULTED.
5. Software writes ``FAULT_CLEAR``. ``RING_HEAD`` is set to ``RING_TAIL``, so every descriptor written
   before the clear is dropped, the fault code reads zero and the context is IDLE.

The fault record, its interrupt and the acceptance of ``FAULT_CLEAR`` are held until step 4, even if the
pages were freed earlier. From the record on, no write of the dead job reaches host memory. Software
rings the doorbell for new work only after the clear.

Steps 1 to 3 never wait for bursts on the bus, the context's own or another's. Only the record of
step 4 waits, and only for the bursts of its own context. When several contexts fault together, the
pages and reservation of each return within 5,000 cycles of its own fault, however long memory holds
any of their bursts, and the other contexts keep their throughput. A faulted context's bursts on the
bus keep their AXI IDs, and its data and key bursts their places among the 32 bursts of their
master, until memory answers them.

A fault reaches its context in the cycle after an ``ABORT`` write, and in the second cycle after any
other fault is reported to the reliability unit (for a watchdog, the cycle in which the count
reaches ``WDOG_BUDGET``). From then on the context reads KILL, takes no further descriptor or
JOB_BEGIN, and gives no OK record for a JOB_END that retires. The job that faulted therefore gets the
fault record alone, and the fault can never reach the next job of the context.

Every host word that the dead job's STOREs wrote before its record holds either its old contents or
the job's right result. The exception is a word that the data DMA finds uncorrectable in its row
buffer. That word is sent as zero and the STORE is reissued, so it can read zero if the job dies
before the reissue has written it again.

A write of 1 to ``ABORT`` runs the same sequence with ``LMF_FAULT_ABORT``. It is accepted in states IDLE
to END and SKIP, also with no job, and ignored in KILL and FAULTED. Each accepted abort gives exactly one
fault record.

A second fault of a context already in KILL or FAULTED adds an error log entry and nothing else. The
record carries the first fault's code.

When ``STATUS.FATAL`` is set, admission stops. Running jobs may complete. Software resets the block.

Fault codes
~~~~~~~~~~~

The code is reported in ``CTX_STATUS``, in the completion record and in the error log. Its values
are the ``LMF_FAULT_*`` definitions of ``rtl/include/lmf_defs.vh`` and ``sw/lmf_regs.h``.

.. list-table::
   :header-rows: 1

   * - code
     - name
     - cause
   * - 0x01
     - ``RESIDUE``
     - second residue or write-port check failure of one micro-operation
   * - 0x02
     - ``UNCORR``
     - uncorrectable operand word or committed page
   * - 0x03
     - ``DATA_BUS``
     - error response on the data master
   * - 0x04
     - ``KEY_BUS``
     - error response on a key limb burst of the key master
   * - 0x05
     - ``WATCHDOG``
     - watchdog expiry
   * - 0x06
     - ``OPCODE``
     - unknown or misplaced opcode
   * - 0x07
     - ``HANDLE``
     - handle run outside 0 to 255
   * - 0x08
     - ``PARAM``
     - limb count, degree, prime index, loop count or parameter block out of range, or a source
       whose degree or prime index differs from the micro-operation's
   * - 0x09
     - ``QUOTA``
     - declared peak above ``QUOTA``, or a job that uses more than it declared
   * - 0x0A
     - ``ADDR``
     - host address outside the context's window, or not 64-byte aligned
   * - 0x0B
     - ``ABORT``
     - host abort
   * - 0x0C
     - ``CTRL_ECC``
     - uncorrectable word in a per-context control entry
   * - 0x0D
     - ``TWIDDLE``
     - uncorrectable twiddle word, and again on the reissue, or an error response on a twiddle table
       fill, reported to every context bound to that fill
   * - 0x0E
     - ``RING_BUS``
     - error response on a descriptor, parameter block or completion record access
   * - 0x0F
     - ``UNMAPPED``
     - a source handle with no version when its micro-operation is bound (never loaded, or freed)

A micro-operation whose sources have both an unmapped handle and a mismatch gives ``UNMAPPED``.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - doorbell written during KILL or FAULTED
     - ``RING_TAIL`` takes the value, nothing is fetched, and the descriptors are dropped by the fault
       clear
   * - abort of a job whose JOB_END retires before the abort reaches the context
     - the job completes with an OK record, then the abort gives a fault record
   * - abort of a job whose JOB_END has not retired when the abort reaches the context
     - one fault record with ``LMF_FAULT_ABORT``, no OK record
   * - fault against JOB_END
     - as for an abort: an OK record first if JOB_END retired before the fault reached the context,
       otherwise only the fault record
   * - faults of several contexts together, or a fault while another context's bursts drain
     - each context's pages return within 5,000 cycles of its own fault, and each record waits for
       the bursts of its own context only
   * - abort during KILL or FAULTED
     - ignored
   * - abort of a job waiting in the admission queue
     - the job leaves the queue. If it is at the head and its admission is under way, the reservation is
       made and returned at once, so contexts behind it wait for that exchange only
   * - two contexts' JOB_BEGIN in one cycle
     - queued in either order
   * - halt set while a descriptor or parameter fetch is in flight
     - the fetch completes and is kept, ``HALTED`` rises after it
   * - halt set while a record is waiting
     - the record is written
   * - ``FAULT_CLEAR`` before the fault record is written, or with no fault
     - ignored. Software writes it again once the state reads FAULTED
   * - doorbell written just before or just after ``FAULT_CLEAR``
     - register writes are applied one per cycle in arrival order. Descriptors up to a tail written
       before the clear are dropped, and a tail written after it is fetched
   * - ring or completion ring reprogrammed while the context is not stopped
     - the write is ignored
   * - ``CPL_HEAD`` written while a record waits for a full ring
     - the record is written once the ring has room
   * - set and clear of one ``IRQ_STATUS`` bit in one cycle
     - the bit stays set
   * - AXI4-Lite read and write in one cycle
     - performed in either order
   * - ``TW_INVAL`` during a table fill
     - the fill completes and its slot is then invalid

Micro-operations
----------------

A micro-operation works on limbs of its own context, named by handles. Every operand is a run of
``CNT + 1`` consecutive handles unless the table says one handle, and limb k of a run is its first
handle plus k. Limb k of the result goes to ``DST + k``. Arithmetic is modulo the prime q of
``PIDX``, element-wise results are formed word by word, and every word written is below q. A
multiplication gives a b 2^-32 mod q, so a factor in Montgomery form (x 2^32 mod q) gives the plain
product.

.. list-table::
   :header-rows: 1

   * - opcode
     - name
     - operands
     - result, for limb k of the run
   * - 0x00
     - ``NOP``
     - none
     - none
   * - 0x01
     - ``FENCE``
     - none
     - none, younger micro-operations of the context wait until every older one has retired
   * - 0x02
     - ``FREE``
     - ``DST``
     - the handles are unmapped when it retires
   * - 0x03
     - ``JOB_END``
     - none
     - ends the job (see Jobs), from a JOB_END descriptor only
   * - 0x10
     - ``ADD``
     - ``SRC0``, ``SRC1``
     - src0 + src1
   * - 0x11
     - ``SUB``
     - ``SRC0``, ``SRC1``
     - src0 - src1
   * - 0x12
     - ``NEG``
     - ``SRC0``
     - -src0
   * - 0x13
     - ``MUL``
     - ``SRC0``, ``SRC1``
     - src0 src1 2^-32
   * - 0x14
     - ``SMUL``
     - ``SRC0``, ``CNST``
     - src0 ``CNST`` 2^-32
   * - 0x15
     - ``MAC``
     - ``SRC0``, ``SRC1``, ``SRC2``
     - src2 + src0 src1 2^-32
   * - 0x16
     - ``BCONV``
     - ``SRC0`` one handle of prime ``IMM[3:0]``, ``SRC2`` one handle, ``CNST``, ``DST`` one handle
     - src2 + s ``CNST`` 2^-32, where s is the word of ``SRC0`` taken as an integer below its own
       prime
   * - 0x17
     - ``COPY``
     - ``SRC0``
     - src0
   * - 0x18
     - ``SADD``
     - ``SRC0``, ``CNST`` below q
     - src0 + ``CNST``
   * - 0x19
     - ``MAC_BROADCAST``
     - ``SRC0`` one handle, ``SRC1``, ``SRC2``, ``IMM``
     - src2 + w src1 2^-32, w one word of ``SRC0`` (see Broadcast multiply-accumulate)
   * - 0x20
     - ``NTT_FWD``
     - ``SRC0``
     - the forward transform, evaluation form (see NTT unit)
   * - 0x21
     - ``NTT_INV``
     - ``SRC0``
     - the inverse transform with the scaling by N^-1, coefficient form (see NTT unit)
   * - 0x30
     - ``AUTO_EVAL``
     - ``SRC0``, ``IMM`` = k
     - src0(X^k) in evaluation form, so word j takes the word of src0 whose point is the k-th power
       of the point of word j
   * - 0x31
     - ``AUTO_COEF``
     - ``SRC0``, ``IMM`` = k
     - src0(X^k) in coefficient form, so coefficient i moves to i k mod N and is negated when
       i k mod 2N is N or above
   * - 0x32
     - ``MONO``
     - ``SRC0``, ``IMM`` = e
     - X^e src0 mod (X^N + 1)
   * - 0x33
     - ``MONO_SUB``
     - ``SRC0``, ``IMM`` = e
     - X^e src0 - src0
   * - 0x34
     - ``EXTRACT``
     - ``SRC0`` one handle, ``IMM`` = j, ``DST`` one handle (``CNT`` 0)
     - X^j src0(X^-1) mod (X^N + 1), so word t is src0[j - t] for t <= j and -src0[N + j - t] for
       t > j, with j below N
   * - 0x35
     - ``MONO_INDIRECT``
     - ``SRC0``, ``SRC1`` one handle, ``IMM``
     - X^e src0, e read from ``SRC1`` (see Indirect monomial multiplication)
   * - 0x36
     - ``MONO_SUB_INDIRECT``
     - ``SRC0``, ``SRC1`` one handle, ``IMM``
     - X^e src0 - src0, e as for ``MONO_INDIRECT``
   * - 0x40
     - ``DECOMP``
     - ``SRC0`` one handle, ``IMM`` the gadget word, ``DST`` a run of l digit limbs
     - digit k of src0, as below
   * - 0x41
     - ``RDIV``
     - ``SRC0``, ``IMM`` = m
     - floor((src0 m + floor(q/2)) / q) mod q, which is src0 m / q rounded to the nearest integer
   * - 0x42
     - ``QREM``
     - ``SRC0`` one handle, ``IMM`` = m, ``DST`` a run of 2 (``CNT`` 1)
     - floor(src0 m / q) mod q in ``DST``, and src0 m mod q in ``DST + 1``
   * - 0x50
     - ``LOAD``
     - ``ADDR``, ``STRIDE``
     - the N words at ``ADDR + k * STRIDE`` on the data master
   * - 0x51
     - ``STORE``
     - ``SRC0``, ``ADDR``, ``STRIDE``
     - none, limb k is written to the N words at ``ADDR + k * STRIDE``
   * - 0x60
     - ``KEY_LOAD``
     - ``ADDR``, ``STRIDE``
     - the N words at ``ADDR + k * STRIDE`` on the key master

``BCONV`` ignores ``CNT``.

- The exponents k, e and j are taken modulo 2N (the low log2 N + 1 bits of ``IMM``). X^N is -1, so
  an exponent of N or above also negates.
- ``DECOMP`` takes the base log b from ``IMM[4:0]`` and the level count l from ``IMM[12:8]``, with
  B = 2^b and l = ``CNT + 1``. Each word x is first rounded to v = floor((x B^l + floor(q/2)) / q)
  mod B^l. Its digits d_0 (the most significant) to d_(l-1) lie in [-B/2, B/2) and satisfy
  d_0 B^(l-1) + ... + d_(l-1) = v modulo B^l, so the carry out of d_0 is dropped. ``DST + k``
  receives d_k mod q.
- Host limbs are N little-endian 32-bit words, word i at byte 4i of the limb. Loaded words must be
  below q, and the load does not check them.
- ``NTT_FWD`` and ``NTT_INV`` take their table address and ``NTT_INV`` its ``CNST`` from the
  expander (see Expansion).

A unit refuses an operand set that it cannot run. The micro-operation then completes as
uncorrectable and the context faults with ``LMF_FAULT_UNCORR``. This happens for ``AUTO_EVAL`` and
``AUTO_COEF`` with an even k, for ``EXTRACT`` with ``CNT`` other than 0, for ``DECOMP`` with b of 0
or above 21, with b l above 31 or with l other than ``CNT + 1``, and for ``QREM`` with ``CNT`` other
than 1.

Order
~~~~~

The micro-operations of a context are dispatched in program order and ordered by their handles. A
source waits until the older writer of its handle has retired clean, and a writer waits for the older
writers of its handle. Every source is bound to its version before a younger writer of its handle is
dispatched, so a destination may name any of the operation's own sources, in place or overlapping.
``JOB_END`` and the micro-operations behind a ``FENCE`` wait for every older micro-operation of the
context. Micro-operations that share no handle complete in any order.

NTT unit
--------

The NTT unit (``lmf_ntt_top``) runs forward and inverse negacyclic transforms of 1,024 to 65,536
points on limbs resident in the scratchpad. It works in constant-geometry passes: every pass reads
whole rows through the unit's one scratchpad read port, runs them through ``LANES/2`` radix-2
butterflies and writes whole rows through its one write port, so no pass ever needs a strided or
per-lane bank access. Twiddles come from a compact table that the key and twiddle streamer holds in
one of its twiddle slots.

Words are canonical residues in ``[0, q)`` with ``2^20 < q < 2^31`` and ``q = 1 mod 2N``. A
twiddle or constant in Montgomery form is ``M(x) = x * 2^32 mod q``, and a multiplier returns
``a * b * 2^-32 mod q``. ``psi`` is the primitive ``2N``-th root of unity of the table.

* The forward transform takes natural-order coefficients to evaluation form: word ``j`` of the
  result is ``a(psi^(2 * bitrev(j) + 1))``, with ``bitrev`` over ``log2 N`` bits.
* The inverse transform takes evaluation form back to natural-order coefficients and includes the
  scaling by ``N^-1``, which the micro-operation's ``CNST`` field carries as ``M(N^-1)``.

Data layout
~~~~~~~~~~~

Word ``i`` of a limb is lane ``i mod LANES`` of row ``i / LANES``. Row ``j`` is in page ``j / 4``
of the limb (from the translation port) and in bank ``j mod 4``. A limb has ``R = N / LANES`` rows.
The unit handles ``4 <= R <= 4,096``, which covers every degree at the full 256 lanes and degrees up
to 65,536 at 16 lanes. Note that a 65,536-point limb at 16 lanes is 1,024 pages, so the source,
destination and scratch of one transform do not fit a 2,048-page scratchpad; 32,768 points is the
practical limit there.

Passes
~~~~~~

Pass ``k`` of a forward transform applies butterfly stages ``s_k`` and ``s_k + 1`` (radix-4) or
stage ``s_k`` alone (radix-2). Stage ``s`` is stage ``s`` of the usual in-place Cooley-Tukey
transform with merged ``psi`` powers. The inverse transform runs the same passes in reverse order
with Gentleman-Sande butterflies and inverse twiddles.

With ``n = log2 N``, the forward transform has ``P = ceil(n / 2)`` passes:

* pass ``k < floor(n / 2)`` is radix-4 with ``s_k = 2k``;
* for odd ``n`` the last pass is radix-2 with ``s = n - 1``.

Putting the radix-2 pass last in the forward transform makes it the first inverse pass, so the last
inverse pass is always the radix-4 pass of stages 1 and 0. All its twiddles are constants, so the
twiddle multipliers are free in that pass and scale the pass's input rows by ``N^-1``.

.. list-table:: Pass schedule, forward order (the inverse runs the rows of each line from right to left)
   :header-rows: 1

   * - N
     - passes
     - radix-4 stage pairs
     - radix-2 stage
     - cycles of pass work at 256 lanes
   * - 1,024
     - 5
     - (0,1) (2,3) (4,5) (6,7) (8,9)
     - none
     - 5 x 8
   * - 2,048
     - 6
     - (0,1) (2,3) (4,5) (6,7) (8,9)
     - 10
     - 5 x 16 + 8
   * - 4,096
     - 6
     - (0,1) ... (10,11)
     - none
     - 6 x 32
   * - 8,192
     - 7
     - (0,1) ... (10,11)
     - 12
     - 6 x 64 + 32
   * - 16,384
     - 7
     - (0,1) ... (12,13)
     - none
     - 7 x 128
   * - 32,768
     - 8
     - (0,1) ... (12,13)
     - 14
     - 7 x 256 + 128
   * - 65,536
     - 8
     - (0,1) ... (14,15)
     - none
     - 8 x 512

A radix-4 pass processes half a row per cycle (``2R`` cycles) and a radix-2 pass a row per cycle
(``R`` cycles). Below about 32 rows a pass waits for the previous pass of the same limb, which is
what batches are for.

Passes alternate between the destination version and the scratch version (``OPND_SCRATCH``, same
size as the destination), so that the last pass writes the destination. Pass ``k`` writes the
destination when ``P - 1 - k`` is even and the scratch version otherwise. Pass 0 reads ``SRC0`` and
every later pass reads what the pass before wrote. The source is never written.

Wirings
~~~~~~~

A pass is cut into groups of ``G`` rows (``G = 4`` radix-4, ``G = 2`` radix-2), and a group into
chunks: eight chunks of ``LANES/8`` radix-4 butterflies, or two chunks of ``LANES/2`` radix-2
butterflies. Butterfly ``b`` of chunk ``t`` of group ``g`` has index ``p = g * LANES + c`` with
lane ``c = t * LANES/8 + b`` (radix-4) or ``c = t * LANES/2 + b`` (radix-2).

.. list-table:: The four wirings
   :header-rows: 1

   * - wiring
     - rows read by group ``g``
     - rows written by group ``g``
     - butterfly input ``k``
     - butterfly output ``k``
   * - radix-4 forward
     - ``g + k R/4``, k = 0..3
     - ``4g + k``
     - lane ``c`` of read row ``k``
     - lane ``(4c + k) mod LANES`` of row ``4g + (4c + k) / LANES``
   * - radix-2 forward
     - ``g + k R/2``, k = 0..1
     - ``2g + k``
     - lane ``c`` of read row ``k``
     - lane ``(2c + k) mod LANES`` of row ``2g + (2c + k) / LANES``
   * - radix-4 transposed
     - ``4g + k``
     - ``g + k R/4``
     - lane ``(4c + k) mod LANES`` of row ``4g + (4c + k) / LANES``
     - lane ``c`` of written row ``k``
   * - radix-2 transposed
     - ``2g + k``
     - ``g + k R/2``
     - lane ``(2c + k) mod LANES`` of row ``2g + (2c + k) / LANES``
     - lane ``c`` of written row ``k``

Forward passes use the forward wirings and inverse passes the transposed ones. A radix-4 butterfly
is two layers of radix-2 butterflies with twiddles ``t0``, ``t1`` and ``t2``:

* forward: layer 1 pairs ``(x0, x2)`` and ``(x1, x3)`` with ``t0``, layer 2 pairs ``(y0, y1)`` with
  ``t1`` and ``(y2, y3)`` with ``t2``, where ``CT(u, v, w) = (u + v w, u - v w)``;
* inverse: layer 1 pairs ``(x0, x1)`` with ``t1`` and ``(x2, x3)`` with ``t2``, layer 2 pairs
  ``(y0, y2)`` and ``(y1, y3)`` with ``t0``, where ``GS(u, v, w) = (u + v, (u - v) w)``.

For butterfly index ``p`` and ``i = p mod 2^s``, the forward twiddles are
``t0 = psi^(2^(n-1-s) + bitrev(i))``, ``t1 = psi^(2^(n-2-s) + bitrev(i)/2)`` and
``t2 = t1 * psi^(N/2)``, with ``bitrev`` over ``n`` bits. A radix-2 pass uses ``t0`` only. The
inverse uses the inverse of each.

The butterfly array has ``LANES/4`` butterflies in each of two layers. A radix-4 chunk goes through
layer 1 and then layer 2 (28 cycles). A radix-2 chunk feeds both layers side by side (14 cycles).

Twiddle table
~~~~~~~~~~~~~

Within a pass each twiddle is a row factor, which depends on the group, times a lane factor, which
depends on the lane. The unit forms the products in its own ``LANES/2`` twiddle multipliers, in step
with the chunks. The table holds the lane factors and row factors of every pass. Its layout depends
on ``n`` and on ``l = log2 LANES``, so host software writes the table for the block's lane count.
Forward and inverse transforms use separate tables with the same layout.

The table is a sequence of 64-byte beats of sixteen 32-bit words, word ``w`` in bytes ``4w`` to
``4w + 3`` (little endian). Every entry is in Montgomery form, and ``r = psi`` in a forward table
and ``r = psi^-1`` in an inverse table. Unused words are zero.

* Beat 0, word 0: ``M(r^(N/2))``. The unit multiplies each ``P1`` below by it to form ``t2``.
* Lane section, from beat 1. The class of forward pass ``k`` is ``m_k = min(s_k, l)``. For each
  distinct class ``m``, in increasing order, two vectors of ``W = max(16, 2^m)`` words follow each
  other, each starting on a beat:

  * ``L0[j] = M(r^bitrev(j mod 2^m))``, for ``j = 0 .. W-1``;
  * ``L1[j] = M(r^(bitrev(j mod 2^m) / 2))``, for ``j = 0 .. W-1``.

  Lane ``c`` of a pass of class ``m`` uses ``L0[c mod W]`` and ``L1[c mod W]``.
* Row section, right after the lane section. For each forward pass ``k`` in order there are
  ``H_k = 2^max(0, s_k - l)`` records of two words, eight records per beat, taking
  ``max(1, H_k / 8)`` beats. Record ``h`` is in beat ``row_base_k + h / 8``, words
  ``2 (h mod 8)`` and ``2 (h mod 8) + 1``:

  * ``P0[h] = M(r^(2^(n-1-s) + bitrev(h * LANES)))``;
  * ``P1[h] = M(r^(2^(n-2-s) + bitrev(h * LANES) / 2))`` in a radix-4 pass, 0 in the radix-2 pass.

Group ``g`` of a pass uses record ``h = g mod H_k``. Butterfly lane ``c`` then gets
``t0 = P0[h] L0[c]``, ``t1 = P1[h] L1[c]`` and ``t2 = P1[h] M(r^(N/2)) L1[c]``, all as Montgomery
products. For ``s = 0`` the lane vectors are all ``M(1)``, so the last inverse pass takes its
twiddles from the record directly.

The request length ``tw_req_beats`` is the table's beat count:

.. list-table:: Table length in beats
   :header-rows: 1

   * - LANES
     - 1,024
     - 2,048
     - 4,096
     - 8,192
     - 16,384
     - 32,768
     - 65,536
   * - 256
     - 52
     - 53
     - 53
     - 55
     - 55
     - 63
     - 63
   * - 64
     - 20
     - 22
     - 22
     - 30
     - 30
     - 62
     - 62
   * - 16
     - 13
     - 21
     - 21
     - 53
     - 53
     - 181
     - 181

Sequence store
--------------

Procedure commands are expanded from microcode that software loads into the sequence store. The store
is the 8,192-word window at 0x8000 to 0xFFFF. Word w sits at address ``0x8000 + 4 * w`` and belongs to
line ``w / 8``, column ``w mod 8``. Words 0 to 63 are the directory. Lines 8 to 1,023 hold the
sequences, each a header line followed by its entry lines. Every word of a line carries SECDED check
bits, so a single upset is corrected on every read, by the host and by the expander alike. The
directory is held in registers.

A descriptor names its sequence by ``SEQ``. The expander looks the number up in the directory, reads
the header, and then emits one micro-operation per entry, running through up to three loops. Every
operand field of an entry is a base taken from the descriptor plus strides times the loop indices.

Reset empties the directory and does not touch the lines. Software writes the store only while no
context holds a procedure command, for example before the first doorbell or with every context halted
and reading ``HALTED``. A write at any other time makes the running commands emit undefined
micro-operations, but each of them is still checked as below, so none reaches outside its own
context's handles, parameters and windows.

Directory
~~~~~~~~~

Directory entry s is word s. An entry whose valid bit is clear is empty. Bits not listed read as zero.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [9:0]
     - line of the sequence's header, 8 to 1,023
   * - [23:16]
     - descriptor opcode that may name the sequence
   * - [31]
     - valid

A procedure descriptor is expanded only when ``SEQ`` is below 64 and its entry is valid, names the
descriptor's own opcode and points at line 8 or above. Several entries can name one opcode, so variants
of a command (other gadget sources, other ciphertext shapes) take their own ``SEQ`` numbers.

Header line
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [7:0]
     - entry count minus one, the entries following the header line
   * - 0
     - [9:8]
     - variable V: 0 gadget levels, 1 prime count P of the job, 2 immediate 1 bits [23:16],
       3 immediate 1 bits [31:24]
   * - 0
     - [11:10]
     - bound B of guarded entries, chosen from the same four values as V
   * - 0
     - [13]
     - tree: loop 1 counts the levels of the degree and V halves at every level (see Loops)
   * - 0
     - [12]
     - gadget: 0 the parameter block (base log and levels of its header), 1 immediate 1 (base log
       in bits [4:0], levels in bits [12:8])
   * - 1 to 3
     - [7:0]
     - loop 0 to 2: first entry, counted from 0
   * - 1 to 3
     - [15:8]
     - last entry
   * - 1 to 3
     - [23:16]
     - count constant, signed
   * - 1 to 3
     - [25:24]
     - count multiplier of V
   * - 1 to 3
     - [31]
     - loop enable

Words 4 to 7 are reserved. The count of an enabled loop is its constant plus its multiplier times V,
computed once when the header is read. It must be 1 to 255.

The gadget word is ``levels << 8 | base log``. It is the ``IMM`` that the external product gives to
``DECOMP``.

Loops
~~~~~

Loop indices i0, i1 and i2 start at zero. After emitting entry e, the expander looks at loops 2, 1 and 0
in that order. An enabled loop whose last entry is e either continues, if its index is below its count
minus one, or restarts at index zero and lets the search go on. The first loop that continues takes
its index up by one and sends the expander to its first entry, and the loops after it in the search are
left alone. If no loop continues, the expander moves to entry e + 1, or ends the command when e is the
last entry.

Loops may be nested or follow each other. An inner loop that ends on the same entry as an outer one
must have the higher number.

A tree sequence (header bit 13 set) walks the levels of a binary tree. Loop 1 then runs log2 N
times, N being the job's degree, and loop 2 runs V' times, where V' is V shifted right by i1 + 1,
or 1 if that is zero. V' is also the V that the limb counts and operand expressions of every entry
see. It is worked out again at every pass through loop 2, so the number of passes follows i1. The
count fields of loops 1 and 2 are ignored and not checked, and loop 0 keeps its count of the header.
With V = 8 at N = 1,024, loop 2 runs 4, 2, 1 and then seven more times 1.

Entry line
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [7:0]
     - micro-operation opcode (``LMF_OP_*``)
   * - 0
     - [11:8]
     - limb count constant
   * - 0
     - [13:12]
     - limb count multiplier of V
   * - 0
     - [19:16]
     - ``CNST`` source
   * - 0
     - [20]
     - guard on ``PIDX``: the entry is dropped unless ``PIDX`` is 0 to B - 1
   * - 0
     - [21]
     - guard on ``IMM``: the entry is dropped unless ``IMM`` is below B
   * - 1 to 7
     - [31:0]
     - operand expressions of ``DST``, ``SRC0``, ``SRC1``, ``SRC2``, ``PIDX``, ``ADDR`` and ``IMM``

An operand expression has this layout.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [3:0]
     - source
   * - [11:4]
     - offset, signed
   * - [16:12], [21:17], [26:22]
     - strides of i0, i1 and i2, signed
   * - [31:27]
     - stride of V, signed

Its index value is ``offset + s0 * i0 + s1 * i1 + s2 * i2 + sV * V``. The source gives the base that
the value is added to.

.. list-table::
   :header-rows: 1

   * - field
     - sources
     - result
   * - ``DST``, ``SRC0``, ``SRC1``, ``SRC2``
     - 0 to 7 handle base 0 to 7 of the descriptor, 8 to 15 zero
     - base + value
   * - ``PIDX``, ``IMM``
     - 0 zero, 1 immediate 0, 2 immediate 1, 3 gadget word, 6 N shifted right, 7 power of two
       plus one, others zero
     - base + value for sources 0 to 3, ``IMM`` modulo 2^32. Source 6 gives N >> v and source 7
       gives 2^v + 1 modulo 2^32, where v is bits [4:0] of the value.
   * - ``ADDR``
     - 1 host address 0 with stride 0, 2 host address 1 with stride 1, others none
     - ``ADDR = address + stride * value``, ``STRIDE = stride``, both zero for none
   * - ``CNST`` (word 0)
     - 0 zero, 1 immediate 0, 2 immediate 1, 3 gadget word, 4 N^-1 (word 5 of the prime beat),
       5 2^64 mod q (word 4 of the prime beat), others zero
     - the source itself

``CNT`` is the limb count minus one, the limb count being the constant plus its multiplier times V.
``LOGN`` is the job's log2 N.

A guard compares the operand value that the expression gives, before the fields that the opcode does
not use are set to zero, so an opcode without ``PIDX`` or ``IMM`` can still carry a guard value in
that field. ``PIDX`` is compared as a signed value and ``IMM`` as an unsigned 32-bit value. With both
guard bits set, both must pass. A dropped entry emits nothing and is not checked, but it takes its
pass through the expander like any other entry, and the loops step over it as usual. An
uncorrectable word in its sequence line or in the descriptor words held for the command still
faults the context with ``LMF_FAULT_CTRL_ECC``, because the guard bits were read from that line.

Expansion
~~~~~~~~~

The direct commands each give one micro-operation. ``JOB_END`` gives ``LMF_OP_JOB_END`` with no
operands. ``UOP`` gives its own opcode, which may be anything but ``LMF_OP_JOB_END``.

Every micro-operation, from a sequence or a direct command, is completed the same way before dispatch.

- Operations on limbs (all but ``NOP``, ``FENCE``, ``FREE`` and ``JOB_END``) take ``LOGN`` from the
  job and ``Q``, ``QINV`` and ``MU`` from the parameter slot, by ``PIDX``.
- ``NTT_FWD`` and ``NTT_INV`` take ``ADDR`` from the forward or inverse twiddle table address of their
  prime. ``NTT_INV`` takes ``CNST`` = N^-1 in Montgomery form, and ``NTT_FWD`` takes zero.
- Fields that the opcode does not use are dispatched as zero: handles that it neither reads nor
  writes, ``CNT`` of ``NOP``, ``FENCE`` and ``JOB_END``, ``IMM`` except for ``BCONV``,
  ``MAC_BROADCAST``, the permutation opcodes, ``DECOMP``, ``RDIV`` and ``QREM``, ``CNST`` except
  for ``SMUL``, ``SADD``, ``BCONV`` and ``NTT_INV``, ``ADDR`` except for ``LOAD``, ``STORE``,
  ``KEY_LOAD`` and the transforms, ``STRIDE`` except for ``LOAD``, ``STORE`` and ``KEY_LOAD``, and
  ``LOGN``, ``PIDX`` and the prime constants of the four control opcodes.

The expander keeps one sequencer per context and picks one operation per cycle, round robin among the
contexts that hold a command and, for a micro-operation, have window credit. An operation takes
7 cycles from its pick to its dispatch at the earliest, and its context can be picked again in the
cycle after the dispatch. A context has at most one operation between pick and dispatch, so the credit
it showed at the pick still holds when the scoreboard takes the micro-operation. One context alone
therefore dispatches one micro-operation of a sequence every 8 cycles, and 8 busy contexts can fill
every cycle with micro-operations that bind and release in one step each (``NOP``, ``FENCE``,
``JOB_END`` and ``FREE`` of an unmapped handle). Streams with limbs go at the binding rates below.
Reading the header of a procedure command costs one such pass before its first entry.
A context passes its next descriptor to the expander only once its previous command has left it, so
a direct command takes 12 cycles from one descriptor of a context to the next.

The scoreboard takes one dispatch per cycle while its window has a free slot and the context has
credit, and the memory manager binds the micro-operations behind it in dispatch order. A
micro-operation has one limb to bind for each handle of its source and destination runs, and
``NTT_FWD`` and ``NTT_INV`` have one more per destination handle for their scratch version. The
binding rates are:

- with nothing to bind, one micro-operation per cycle for the block. This covers ``NOP``, ``FENCE``,
  ``JOB_END`` and every micro-operation of a context that is being killed or released;
- with limbs, one limb step per cycle. The first step of a micro-operation follows the last step of
  the one before it in the next cycle.

The memory manager's control pipeline has two lanes that each take one step per cycle. Bind steps
go in the bind lane. Retires, deferred drops and the unmapping of a closing context share the
release lane. A retire takes one step per limb, a destination limb that replaces a mapped version
takes one more to drop the old version, and so does a FREE of a mapped handle. A retire with nothing
to bind takes no step and does not wait behind other retires. A steady stream of
micro-operations with limbs therefore binds one micro-operation per the larger of its bind steps and
its release steps, for example one per cycle for FREEs of unmapped handles, one every 2 cycles for
one-limb LOADs over mapped handles and one every 4 cycles for one-limb ADDs whose destination is
mapped.

A host access to a store line takes the store's port in its cycle, and the pick waits one cycle.

Checks and faults
~~~~~~~~~~~~~~~~~

Every micro-operation is checked before it is dispatched, so nothing that fails reaches the scoreboard
and no burst is issued for a bad address. The first failing check, in the order of the table, gives
the fault code.

.. list-table::
   :header-rows: 1

   * - check
     - fault code
   * - descriptor opcode other than 0x02 to 0x07 and 0x10 to 0x1B, or a procedure descriptor whose
       directory entry is missing, empty, for another opcode or below line 8
     - ``LMF_FAULT_OPCODE``
   * - uncorrectable word in the sequence line or in the descriptor words held for the command
     - ``LMF_FAULT_CTRL_ECC``
   * - loop count outside 1 to 255
     - ``LMF_FAULT_PARAM``
   * - micro-operation opcode not in the micro-operation section, or ``LMF_OP_JOB_END`` from any
       descriptor but ``JOB_END``
     - ``LMF_FAULT_OPCODE``
   * - limb count outside 1 to 8 for an opcode with operands; for an operation on limbs, ``LOGN``
       other than the job's log2 N or ``PIDX`` outside 0 to P - 1; ``IMM[3:0]`` of ``BCONV`` not
       below P
     - ``LMF_FAULT_PARAM``
   * - a handle of a used operand below 0, or the last handle of its run above 255
     - ``LMF_FAULT_HANDLE``
   * - uncorrectable word in the prime constants
     - ``LMF_FAULT_CTRL_ECC``
   * - ``ADDR`` or ``STRIDE`` not a multiple of 64, or the range outside its window
     - ``LMF_FAULT_ADDR``

The ranges of ``LOAD``, ``STORE`` and ``KEY_LOAD`` are those of the host address windows section. A
transform reads the bytes from its table address up to 64 times the table length in beats, with the
table length of the NTT section at the configured lane count, from the read window. The windows are
read when the micro-operation is checked.

A fault is reported to the reliability unit with the context and code, and with a detail word for the
error log (``ERRLOG_INFO``). For ``LMF_FAULT_ADDR`` it is the low 32 bits of the first byte of the
range. Otherwise bits [7:0] hold the micro-operation opcode, or the descriptor opcode for a fault found
in the descriptor or the header, and bits [25:16] hold the store line of the entry or header, zero for
a direct command and for a descriptor that names no sequence.

The micro-operations of the command before the faulting one have been dispatched, and none after it
will be. The context then takes and drops its descriptors until the kill that follows, or until a new
parameter block arrives.

A kill drops the context's command and every operation of it between pick and output buffer at once.
A micro-operation of the context that is offered to the scoreboard when the kill starts stays offered,
and the scoreboard takes and drops it. One that waits in the output buffer behind another context's
micro-operation is marked dropped and leaves the buffer without an offer when it reaches the head.
The expander acknowledges once it holds nothing of the context but such dropped entries, so it never
waits for another context's dispatch. The context is picked again only after its dropped entry has
left the buffer.

Shipped microcode
~~~~~~~~~~~~~~~~~

The microcode source is in ``sw/microcode``. ``sw/seqasm.py`` assembles it into lines of register
address and value, every directory word included, for software to write through the window.

.. list-table::
   :header-rows: 1

   * - ``SEQ``
     - command
   * - 0
     - ``CMULT``, CKKS tensor product with relinearization, digits of one prime and one special
       prime
   * - 1
     - ``ROTATE``, automorphism X to X^k with key switching, digits of one prime and one special
       prime
   * - 2
     - ``KEYSWITCH``, hybrid key switching with digits of one prime and one special prime
   * - 3
     - ``RESCALE``, CKKS rescale by the last prime
   * - 4
     - ``MOD_RAISE``, CKKS modulus raising from prime 0 to every prime of the job
   * - 5
     - ``MOD_LOWER``, CKKS level drop
   * - 6
     - ``CMUX``, TFHE CMUX for k = 1
   * - 7
     - ``EXT_PRODUCT``, TFHE external product for k = 1
   * - 8
     - ``BLIND_ROTATE`` with l = 2
   * - 9
     - ``LWE_KEYSWITCH`` with l = 3
   * - 10
     - ``SAMPLE_EXTRACT``
   * - 11
     - ``PACK``, merge of two ciphertexts
   * - 12
     - ``BLIND_ROTATE`` with l = 3
   * - 13
     - ``LWE_KEYSWITCH`` with l = 2
   * - 14
     - ``MOD_LOWER`` as BFV modulus switching with rounding
   * - 15
     - ``PACK``, trace step
   * - 16, 17
     - ``KEYSWITCH`` with digits of 2 or 3 primes and as many special primes
   * - 18, 19
     - ``CMULT`` with digits of 2 or 3 primes and as many special primes
   * - 20, 21
     - ``ROTATE`` with digits of 2 or 3 primes and as many special primes
   * - 22
     - ``PACK``, LWE samples to RLWE ciphertexts
   * - 23
     - ``CMULT`` as the BFV multiply with relinearization, Q of one prime
   * - 24
     - ``PACK``, LWE samples to one RLWE ciphertext, the whole tree, gadget levels 3
   * - 25, 26, 27
     - ``KEYSWITCH``, ``CMULT`` and ``ROTATE`` at any level with one key, digits of 2 primes and
       2 special primes placed first in the parameter block
   * - 28 to 31
     - ``CMULT`` steps of the BFV multiply over L primes: digits, product over Q, product over the
       auxiliary base, correction

External product
~~~~~~~~~~~~~~~~

``EXT_PRODUCT`` multiplies an RLWE ciphertext (a, b) by an RGSW key and returns (a', b') in
coefficient form. The gadget base log and the number of levels l come from the job's parameter block.
l must be 1 to 4, so that the 2l digit limbs fit one batched transform. Other values fault with
``LMF_FAULT_PARAM`` before the transform is dispatched.

.. list-table::
   :header-rows: 1

   * - operand
     - meaning
   * - handle base 0 (h0)
     - input, a in h0 and b in h0 + 1, coefficient form
   * - handle base 1 (h1)
     - output, a' in h1 and b' in h1 + 1, coefficient form. It may equal h0.
   * - handle base 2 (h2)
     - scratch run of 2l + 4 handles: accumulators h2 and h2 + 1, key limbs h2 + 2 and h2 + 3,
       digits of a from h2 + 4 and digits of b from h2 + 4 + l. They are unmapped at the end.
   * - host address 0, stride 0
     - key limb c of row r at ``address + (2r + c) * stride``
   * - immediate 0
     - prime index
   * - handle bases 3 to 7, host address 1, stride 1, immediate 1
     - not used

Key row r = p * l + j belongs to digit j of input polynomial p (a, then b). Limb 0 of a row
accumulates into a' and limb 1 into b'. Key limbs are in evaluation form and in Montgomery form
(k * 2^32 mod q), because ``MUL`` and ``MAC`` multiply by 2^-32.

The sequence emits these micro-operations, 9 + 3 (2l - 1) in all (18 for l = 2, 24 for l = 3).

.. list-table::
   :header-rows: 1

   * - micro-operations
     - operands
   * - ``DECOMP``
     - ``DST`` h2 + 4 (``CNT`` l - 1), ``SRC0`` h0, ``IMM`` the gadget word
   * - ``DECOMP``
     - ``DST`` h2 + 4 + l (``CNT`` l - 1), ``SRC0`` h0 + 1, ``IMM`` the gadget word
   * - ``NTT_FWD``
     - ``DST`` and ``SRC0`` h2 + 4, ``CNT`` 2l - 1
   * - ``KEY_LOAD``
     - ``DST`` h2 + 2 (``CNT`` 1), row 0
   * - ``MUL``, c = 0 and 1
     - ``DST`` h2 + c, ``SRC0`` h2 + 4, ``SRC1`` h2 + 2 + c
   * - for r = 1 to 2l - 1: ``KEY_LOAD``
     - ``DST`` h2 + 2 (``CNT`` 1), row r
   * - and ``MAC``, c = 0 and 1
     - ``DST`` and ``SRC2`` h2 + c, ``SRC0`` h2 + 4 + r, ``SRC1`` h2 + 2 + c
   * - ``NTT_INV``
     - ``DST`` h1, ``SRC0`` h2, ``CNT`` 1
   * - ``FREE``
     - h2 to h2 + 3
   * - ``FREE``
     - h2 + 4 to h2 + 3 + 2l

Every limb operation has ``PIDX`` from immediate 0 and the job's degree.

CMUX
~~~~

``CMUX`` returns d0 + ExtProd(C, d1 - d0) for two RLWE ciphertexts d0 and d1 and an RGSW key C. When C
encrypts 1 the result decrypts to the message of d1, and when C encrypts 0 to that of d0. The external
product part is exactly the one of ``EXT_PRODUCT``, with the same key layout, gadget and limit of l = 1
to 4.

.. list-table::
   :header-rows: 1

   * - operand
     - meaning
   * - handle base 0 (h0)
     - d0, a in h0 and b in h0 + 1, coefficient form
   * - handle base 1 (h1)
     - d1, a in h1 and b in h1 + 1, coefficient form
   * - handle base 2 (h2)
     - output pair, coefficient form. It may equal h0 or h1.
   * - handle base 3 (h3)
     - scratch run of 2l + 4 handles as for the external product: accumulators h3 and h3 + 1, key
       limbs h3 + 2 and h3 + 3, digits from h3 + 4. The difference d1 - d0 is held in h3 + 2 and
       h3 + 3 until it is decomposed. The run is unmapped at the end.
   * - host address 0, stride 0
     - key limb c of row r at ``address + (2r + c) * stride``
   * - immediate 0
     - prime index
   * - handle bases 4 to 7, host address 1, stride 1, immediate 1
     - not used

The sequence emits 12 + 3 (2l - 1) micro-operations (21 for l = 2, 27 for l = 3).

.. list-table::
   :header-rows: 1

   * - micro-operations
     - operands
   * - ``SUB``
     - ``DST`` h3 + 2, ``SRC0`` h1, ``SRC1`` h0, ``CNT`` 1
   * - ``DECOMP``, twice
     - ``DST`` h3 + 4 and h3 + 4 + l (``CNT`` l - 1), ``SRC0`` h3 + 2 and h3 + 3
   * - ``FREE``
     - h3 + 2 and h3 + 3
   * - ``NTT_FWD`` to ``NTT_INV``
     - as for the external product, with h3 in place of h2 and ``NTT_INV`` writing h3 and h3 + 1 in
       place
   * - ``ADD``
     - ``DST`` h2, ``SRC0`` h0, ``SRC1`` h3, ``CNT`` 1
   * - ``FREE``, twice
     - h3 to h3 + 3, then h3 + 4 to h3 + 3 + 2l

With l = 5 or more the ``NTT_FWD`` faults with ``LMF_FAULT_PARAM``, after the ``SUB``, both
``DECOMP`` and the ``FREE`` have been dispatched.

Sample extraction
~~~~~~~~~~~~~~~~~

``SAMPLE_EXTRACT`` writes V consecutive LWE samples of an RLWE ciphertext (a, b), whose phase is
b - a s, to host memory. Sample j is the mask a_j with ``a_j[k] = a[j - k]`` for k <= j and
``a_j[k] = -a[N + j - k]`` for k > j, and the body b[j], so that b[j] - <a_j, s> is coefficient j of
the phase. The samples are those of indices first to first + V - 1.

.. list-table::
   :header-rows: 1

   * - operand
     - meaning
   * - handle base 0 (h0)
     - input, a in h0 and b in h0 + 1, coefficient form
   * - handle base 1 (h1)
     - scratch run of 2 handles, unmapped at the end
   * - host address 0, stride 0
     - mask of sample first + t, for t = 0 to V - 1, as one limb of N words at
       ``address + t * stride``
   * - host address 1
     - body limb of N words, the polynomial X^-first b. Word t is b[first + t] for t < N - first
       and -b[first + t - N] above, so words 0 to V - 1 are the bodies.
   * - immediate 0
     - first, 0 to N - 1
   * - immediate 1
     - bits [4:0] prime index, bits [12:8] zero, bits [23:16] V, 1 to 255
   * - handle bases 2 to 7, stride 1
     - not used

first + V must not exceed N. Software extracts more than 255 samples with several commands. The
prime index is read through the gadget word (gadget source immediate 1), because immediate 0 holds
the first index and immediate 1 also holds V, so bits [12:8] must be zero.

The sequence emits 2V + 4 micro-operations.

.. list-table::
   :header-rows: 1

   * - micro-operations
     - operands
   * - for t = 0 to V - 1: ``EXTRACT``
     - ``DST`` h1, ``SRC0`` h0, ``IMM`` first + t
   * - and ``STORE``
     - ``SRC0`` h1, mask address of sample first + t
   * - ``EXTRACT``
     - ``DST`` h1, ``SRC0`` h0 + 1, ``IMM`` first
   * - ``EXTRACT``
     - ``DST`` h1 + 1, ``SRC0`` h1, ``IMM`` 0
   * - ``STORE``
     - ``SRC0`` h1 + 1, host address 1
   * - ``FREE``
     - h1 and h1 + 1

The two extractions of b give the body limb because ``EXTRACT`` at index j computes X^j b(X^-1),
and applying it twice with j = first and then 0 leaves X^-first b.

Blind-rotation step
~~~~~~~~~~~~~~~~~~~

``BLIND_ROTATE`` runs steps first to first + V - 1 of a TFHE blind rotation on an accumulator ACC:

    ACC = ACC + ExtProd(BSK_i, X^(a_i) ACC - ACC)

a_i is word i of an LWE mask held in the scratchpad after it was switched to modulus 2N, for example
by ``RDIV`` with ``IMM`` = 2N. Only the low log2 N + 1 bits of the word are used, so the value 2N
that rounding can give acts as 0. With BSK_i an RGSW encryption of s_i, each step multiplies the
phase of ACC by X^(a_i s_i). The rotation by the body before the first step (a ``MONO``) and the
sample extraction after the last step are not part of the command.

.. list-table::
   :header-rows: 1

   * - operand
     - meaning
   * - handle base 0 (h0)
     - ACC, a in h0 and b in h0 + 1, coefficient form, updated in place
   * - handle base 1 (h1)
     - the switched LWE mask, one limb, a_i in word i
   * - handle base 2 (h2)
     - scratch run of 2l + 4 handles, laid out as for the external product, unmapped at the end of
       every step
   * - host address 0, stride 0
     - key of index first. Limb c of row r of BSK_(first + t) is at
       ``address + (4l t + 2r + c) * stride``, in the row order and form of the external product key
   * - immediate 0
     - prime index
   * - immediate 1
     - bits [15:0] first, bits [23:16] V, 1 to 255
   * - handle bases 3 to 7, host address 1, stride 1
     - not used

first + V must not exceed N. V is the loop count, so the digit count is fixed in each sequence:
``SEQ`` 8 is for l = 2 and ``SEQ`` 12 for l = 3. The gadget comes from the parameter block, and its levels must equal the
sequence's l.

Each step emits 11 + 3 (2l - 1) micro-operations for l = 2 (20 in all) and 27 for l = 3, whose
scratch run is freed by two ``FREE`` operations.

.. list-table::
   :header-rows: 1

   * - micro-operations
     - operands
   * - ``MONO_SUB_INDIRECT``
     - ``DST`` h2 + 2, ``SRC0`` h0, ``CNT`` 1, ``SRC1`` h1, ``IMM`` immediate 1 + t
   * - ``DECOMP``, twice, and ``FREE``
     - as for ``CMUX``, with h2 in place of h3
   * - ``NTT_FWD`` to ``NTT_INV``
     - as for the external product, key rows from ``address + 4l t * stride``, ``NTT_INV`` in place
   * - ``ADD``
     - ``DST`` h0, ``SRC0`` h0, ``SRC1`` h2, ``CNT`` 1
   * - ``FREE``
     - h2 to h2 + 3 + 2l (two operations for l = 3)

Indirect monomial multiplication
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The blind rotation needs a monomial exponent that is read from the scratchpad, because a_i is data.
Two permutation-unit opcodes take it from a word of a second source.

.. list-table::
   :header-rows: 1

   * - opcode
     - name
     - result for each limb k of the run
   * - 0x35
     - ``MONO_INDIRECT``
     - ``DST + k`` = X^e (``SRC0 + k``)
   * - 0x36
     - ``MONO_SUB_INDIRECT``
     - ``DST + k`` = X^e (``SRC0 + k``) - (``SRC0 + k``)

- e is word ``IMM mod N`` of the limb ``SRC1``, reduced modulo 2N by keeping its low log2 N + 1
  bits. Bits of ``IMM`` at and above log2 N are ignored.
- Every limb of the run uses the same e. The result equals ``MONO`` or ``MONO_SUB`` with ``IMM`` = e.
- ``MONO_INDIRECT`` serves the rotation by the body before the first blind-rotation step. A body
  word that was negated before the switch to modulus 2N gives X^-b directly.
- ``SRC1`` is one handle with the degree and prime index of the operation. It is checked, bound and
  ordered like every other source, so an ``RDIV`` that writes it completes before the exponent is
  read.
- ``IMM`` is dispatched as given, and the limb count, handle and parameter checks of the expansion
  apply as to ``MONO``.
- If the exponent word is poisoned, every word written is poisoned and the operation completes with
  the uncorrectable status. If the word fails its carried residue check, the operation completes
  with the retryable residue status.

LWE key switching
~~~~~~~~~~~~~~~~~

``LWE_KEYSWITCH`` switches an LWE sample (a, b) of dimension N under the key s to a sample of a
smaller dimension n under the key s'. A sample of dimension n is held in one limb of degree N, with
the mask in words 0 to n - 1, the body in word n and zero above, so n must be below N. The key row
K(i, j) is such a sample encrypting s_i g_j under s', where g_j is the weight of digit j of the
signed gadget decomposition (digit 0 the most significant). The command adds, for the indices i from
first to first + V - 1,

    ACC = ACC - sum over j of digit_j(a_i) K(i, j)

to an accumulator ACC in place. Software starts ACC with b in word n and zeros elsewhere, and covers
the indices 0 to N - 1 with as many commands as it needs, each with first + V at most N. The phase
of the final ACC under s' is then the phase of (a, b) under s plus the key and rounding noise. After
an ``RDIV`` to modulus 2N, ACC is in the form that ``BLIND_ROTATE`` reads, a_i in word i.

.. list-table::
   :header-rows: 1

   * - operand
     - meaning
   * - handle base 0 (h0)
     - the mask a, one limb, a_i in word i
   * - handle base 1 (h1)
     - ACC, one limb, updated in place
   * - handle base 2 (h2)
     - scratch run of 2l handles, digits from h2 and key rows from h2 + l, unmapped at the end
   * - host address 0, stride 0
     - key rows of index first. Row j of index first + t is at ``address + (l t + j) * stride``,
       negated and in Montgomery form, because ``MAC_BROADCAST`` adds and multiplies by 2^-32
   * - immediate 0
     - prime index
   * - immediate 1
     - bits [15:0] first, bits [23:16] V, 1 to 255
   * - handle bases 3 to 7, host address 1, stride 1
     - not used

Each l has its own sequence, ``SEQ`` 9 for l = 3 and ``SEQ`` 13 for l = 2, and the gadget comes
from the parameter block, whose levels must equal the sequence's l. The sequence emits
2 + V (l + 1) micro-operations.

.. list-table::
   :header-rows: 1

   * - micro-operations
     - operands
   * - ``DECOMP``
     - ``DST`` h2 (``CNT`` l - 1), ``SRC0`` h0, ``IMM`` the gadget word
   * - for t = 0 to V - 1: ``KEY_LOAD``
     - ``DST`` h2 + l (``CNT`` l - 1), rows of index first + t
   * - and for j = 0 to l - 1: ``MAC_BROADCAST``
     - ``DST`` and ``SRC2`` h1, ``SRC0`` h2 + j, ``SRC1`` h2 + l + j, ``IMM`` immediate 1 + t
   * - ``FREE``
     - h2 to h2 + 2l - 1

Broadcast multiply-accumulate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Key switching multiplies one digit by a whole key row, so one factor is a single scratchpad word
that every lane needs. One arithmetic opcode serves it.

.. list-table::
   :header-rows: 1

   * - opcode
     - name
     - result for each limb k of the run
   * - 0x19
     - ``MAC_BROADCAST``
     - ``DST + k`` = (``SRC2 + k``) + w (``SRC1 + k``) 2^-32 mod q

- w is word ``IMM mod N`` of the limb ``SRC0``, the same for every lane and every limb of the run.
  Bits of ``IMM`` at and above log2 N are ignored.
- ``SRC0`` is one handle. ``SRC1`` and ``SRC2`` are runs of ``CNT + 1`` limbs. All three have the
  degree and prime index of the operation and are checked, bound and ordered like the sources of
  ``MAC``.
- ``IMM`` is dispatched as given. The limb count, handle and parameter checks of the expansion apply
  as to ``MAC``.
- A poisoned w poisons every word written, and the operation completes with the uncorrectable
  status. A w that fails its carried residue check completes it with the retryable residue status.
  The multiplier and adder checks are those of ``MAC``.

LWE-to-RLWE packing
~~~~~~~~~~~~~~~~~~~

``PACK`` packs n = 2^d LWE samples of dimension N, 1 <= n <= N, into one RLWE ciphertext with the
recursive packing of Chen, Dai, Kim and Song ("Efficient Homomorphic Conversion Between (Ring) LWE
Ciphertexts"). Sample j has the mask a_j and the body b_j under the ring secret s read as
an N-word vector, and its phase is b_j - <a_j, s>. The packed ciphertext has the phase

    N (phase_0 + phase_1 X^(N/n) + ... + phase_(n-1) X^((n-1) N/n))

plus the key switching noise, and every other coefficient of its phase is zero apart from that
noise. Software that wants the messages themselves encodes them with a scale N times smaller.

The packing is built from three steps.

- A conversion turns a sample into an RLWE ciphertext (a, b) whose phase has the sample's phase as
  its constant coefficient. ``EXTRACT`` at index 0 turns a mask into such an a, and ``EXTRACT`` at
  index t brings word t of the body limb to word 0.
- A merge of two ciphertexts E and O into E, with the monomial exponent e and the automorphism
  exponent g:

      E = (E + X^e O) + tau_g(E - X^e O)

  where tau_g maps X to X^g and then switches the key from s(X^g) back to s.
- A trace step, E = E + tau_g(E), which is a merge with O = 0.

For ciphertexts r = 0 to n - 1, merge level k = 1 to d has e = N / 2^k and g = 2^k + 1, and merges
ciphertext r + n / 2^k into ciphertext r for every r below n / 2^k. The trace steps for k = d + 1 to
log2 N with g = 2^k + 1 then clear the coefficients that are not multiples of N / n.

``SEQ`` 24 runs the whole packing in one command: n conversions, then for every level k = 1 to
log2 N the merges of that level, with V' = max(1, n / 2^k) merges of ciphertext r + V' into r. The
merge clears its O afterwards, so past level d the single merge of each level reads the cleared
ciphertext 1 and is a trace step. The same packing can also be run one step per command with
``SEQ`` 22 (conversions), ``SEQ`` 11 (one merge) and ``SEQ`` 15 (one trace step). A merge can then
run as soon as both of its inputs exist, so software may interleave conversions and merges to keep
fewer ciphertexts resident.

The key of an automorphism has l rows. Row j is an RLWE encryption under s of -g_j s(X^g), where g_j
is the weight of digit j of the signed gadget decomposition, in evaluation form and in Montgomery
form. The key switching decomposes the a of the automorphism, multiplies the digits into the rows
and adds the sum to the automorphism, so the result decrypts under s to the automorphism's phase.

.. list-table:: Operands of ``SEQ`` 24
   :header-rows: 1

   * - operand
     - meaning
   * - handle base 0 (h0)
     - run of n masks, mask t in h0 + t, left as they are
   * - handle base 1 (h1)
     - run of n ciphertexts, ciphertext t with a in h1 + 2t and b in h1 + 2t + 1. The packed
       ciphertext is left in h1 and h1 + 1, coefficient form. Ciphertexts 1 to n - 1 are left
       mapped, holding zero.
   * - handle base 2 (h2)
     - body limb, body of sample t in word t, as ``SAMPLE_EXTRACT`` writes it
   * - handle base 3 (h3)
     - scratch run of 9 handles as h2 of ``SEQ`` 11 with l = 3, unmapped after every merge
   * - host address 0, stride 0
     - keys of the levels one after the other: limb c of row j of the key of g = 2^k + 1 at
       ``address + (6 (k - 1) + 2j + c) * stride``
   * - immediate 0
     - prime index
   * - immediate 1
     - bits [23:16] n, a power of two from 2 to 64
   * - handle bases 4 to 7, host address 1, stride 1
     - not used

The gadget comes from the parameter block, and its levels must be 3, because the sequence holds three
key rows. Every limb operation has ``PIDX`` from immediate 0. The runs must not overlap, and n is at
most 64 so that they fit the 256 handles of a context. The sequence emits 2n + 21 (n - 1 + log2 N - d)
micro-operations, for example 310 for n = 8 at N = 1,024 and 820 for n = 32.

.. list-table:: ``SEQ`` 24
   :header-rows: 1

   * - micro-operations
     - operands
   * - for t = 0 to n - 1: ``EXTRACT``
     - ``DST`` h1 + 2t, ``SRC0`` h0 + t, ``IMM`` 0
   * - and ``EXTRACT``
     - ``DST`` h1 + 2t + 1, ``SRC0`` h2, ``IMM`` t
   * - for k = 1 to log2 N and r = 0 to V' - 1: the 20 operations of ``SEQ`` 11 for l = 3
     - E = h1 + 2r, O = h1 + 2r + 2V', h3 in place of h2, e = N >> k (``IMM`` source 6),
       g = 2^k + 1 (``IMM`` source 7), key rows of level k
   * - and ``SUB``
     - ``DST``, ``SRC0`` and ``SRC1`` O, ``CNT`` 1, which clears O

.. list-table:: Operands of ``SEQ`` 22
   :header-rows: 1

   * - operand
     - meaning
   * - handle base 0 (h0)
     - run of V masks, mask t in h0 + t
   * - handle base 1 (h1)
     - output, ciphertext t with a in h1 + 2t and b in h1 + 2t + 1, coefficient form
   * - handle base 2 (h2)
     - body limb, body of sample t in word first + t, as ``SAMPLE_EXTRACT`` writes it
   * - immediate 0
     - first, 0 to N - 1
   * - immediate 1
     - bits [4:0] prime index, bits [12:8] zero, bits [23:16] V, 1 to 255
   * - handle bases 3 to 7, host addresses, strides
     - not used

first + V must not exceed N. The prime index is read through the gadget word, as for
``SAMPLE_EXTRACT``. The sequence emits 2V micro-operations, for t = 0 to V - 1 an ``EXTRACT`` with
``DST`` h1 + 2t, ``SRC0`` h0 + t and ``IMM`` 0, and an ``EXTRACT`` with ``DST`` h1 + 2t + 1,
``SRC0`` h2 and ``IMM`` first + t. It frees nothing.

.. list-table:: Operands of ``SEQ`` 11 and ``SEQ`` 15
   :header-rows: 1

   * - operand
     - meaning
   * - handle base 0 (h0)
     - E, a in h0 and b in h0 + 1, coefficient form, updated in place
   * - handle base 1 (h1)
     - O, a in h1 and b in h1 + 1, coefficient form, left as it is (``SEQ`` 11 only)
   * - handle base 2 (h2)
     - scratch run of l + 6 handles, unmapped at the end: X^e O and then tau_g in h2 and h2 + 1,
       E - X^e O and then the accumulators in h2 + 2 and h2 + 3, key rows in h2 + 4 and h2 + 5,
       digits from h2 + 6
   * - host address 0, stride 0
     - key of g, limb c of row j at ``address + (2j + c) * stride``
   * - immediate 0
     - e, below 2N (``SEQ`` 11 only)
   * - immediate 1
     - g, odd and below 2N
   * - handle bases 3 to 7, host address 1, stride 1
     - not used

For ``SEQ`` 11 and 15 the gadget comes from the parameter block, and l must be 2 to 8. With l = 1
the key-row loop has a count of zero, so the command faults with ``LMF_FAULT_PARAM`` before its first micro-operation. With
l above 8 the ``DECOMP`` faults with ``LMF_FAULT_PARAM`` after the operations before it have been
dispatched. Both sequences work on prime 0 of the job, because the two immediates carry the
exponents and the gadget word is needed for the decomposition.

``SEQ`` 11 emits 11 + 3l micro-operations (17 for l = 2, 20 for l = 3) and ``SEQ`` 15 emits 8 + 3l.

.. list-table:: ``SEQ`` 11
   :header-rows: 1

   * - micro-operations
     - operands
   * - ``MONO``
     - ``DST`` h2, ``SRC0`` h1, ``CNT`` 1, ``IMM`` e
   * - ``SUB``
     - ``DST`` h2 + 2, ``SRC0`` h0, ``SRC1`` h2, ``CNT`` 1
   * - ``ADD``
     - ``DST`` h0, ``SRC0`` h0, ``SRC1`` h2, ``CNT`` 1
   * - ``AUTO_COEF``
     - ``DST`` h2, ``SRC0`` h2 + 2, ``CNT`` 1, ``IMM`` g
   * - ``DECOMP``
     - ``DST`` h2 + 6 (``CNT`` l - 1), ``SRC0`` h2, ``IMM`` the gadget word
   * - ``NTT_FWD``
     - ``DST`` and ``SRC0`` h2 + 6, ``CNT`` l - 1
   * - ``KEY_LOAD``
     - ``DST`` h2 + 4 (``CNT`` 1), row 0
   * - ``MUL``, c = 0 and 1
     - ``DST`` h2 + 2 + c, ``SRC0`` h2 + 6, ``SRC1`` h2 + 4 + c
   * - for j = 1 to l - 1: ``KEY_LOAD``
     - ``DST`` h2 + 4 (``CNT`` 1), row j
   * - and ``MAC``, c = 0 and 1
     - ``DST`` and ``SRC2`` h2 + 2 + c, ``SRC0`` h2 + 6 + j, ``SRC1`` h2 + 4 + c
   * - ``NTT_INV``
     - ``DST`` and ``SRC0`` h2 + 2, ``CNT`` 1
   * - ``ADD``
     - ``DST`` h2 + 3, ``SRC0`` h2 + 3, ``SRC1`` h2 + 1
   * - ``ADD``
     - ``DST`` h0, ``SRC0`` h0, ``SRC1`` h2 + 2, ``CNT`` 1
   * - ``FREE``
     - h2 to h2 + 5
   * - ``FREE``
     - h2 + 6 to h2 + 5 + l

``SEQ`` 15 is the same without the first three operations, and its ``AUTO_COEF`` reads h0.

Programmable bootstrap
~~~~~~~~~~~~~~~~~~~~~~

A TFHE bootstrap of an LWE sample of dimension n, held in one limb as in the LWE key switching
section, needs no command of its own. Messages take p values, and message m is encoded as m q / 2p,
so that its phase after the switch to modulus 2N lies in [0, N). Word k of the test polynomial TV
holds f(floor(k p / N)) times the output scale. The job runs:

#. ``RDIV`` of the sample with ``IMM`` = 2N for the switched mask, and ``NEG`` then ``RDIV`` for the
   negated switched body;
#. ``MONO_INDIRECT`` of the accumulator (0, TV) by word n of the negated body;
#. ``BLIND_ROTATE`` of indices 0 to n - 1;
#. ``EXTRACT`` at 0 of the accumulator's a for the mask of sample 0, and ``MONO`` by X^n of its b
   followed by a ``MUL`` with a limb that holds M(1) in word n and zero elsewhere, for the body in
   word n;
#. ``LWE_KEYSWITCH`` of indices 0 to N - 1 back to the key of dimension n.

The result decrypts to f(m) times the output scale. Software adds half a box (q / 4p) to the body
before the bootstrap, so that noise of either sign keeps the switched phase inside its box.

CKKS ciphertexts
~~~~~~~~~~~~~~~~

The CKKS commands work on a ciphertext (c0, c1) that decrypts as c0 + c1 s modulo Q, the product of
the primes of its level. A ciphertext of level V is held as V limb pairs in evaluation form, prime by
prime in the order of the parameter block: c0 mod q_i in handle h + 2i and c1 mod q_i in h + 2i + 1.
The pair of one prime is one run of two limbs, so every limb operation of these sequences carries
both polynomials.

An output run must either equal the input run or not overlap it, and must not overlap a scratch
run. Rescale, modulus raise and key switching need per-prime constants that no ``CNST`` source
gives, so they read them from a key table of constant limbs (every word of a limb equal) that
software writes once per parameter set.

Rescale
~~~~~~~

``RESCALE`` divides a ciphertext of level V by its last prime q_l = q_(V-1) and drops that prime.
Every coefficient c of c0 and c1, taken as an integer modulo Q, becomes round(c / q_l), computed
exactly as (c - r) / q_l with r the centred remainder of c modulo q_l, in ``[-h, h]`` for
h = floor(q_l / 2). The scale of the message is divided by q_l, and the rounding adds at most 1/2
to each coefficient.

.. list-table::
   :header-rows: 1

   * - operand
     - meaning
   * - handle base 0 (h0)
     - input of V limb pairs, evaluation form, not changed unless h1 equals h0
   * - handle base 1 (h1)
     - output of V - 1 limb pairs, evaluation form. It may equal h0, and the last input pair is then
       left for software to free.
   * - handle base 2 (h2)
     - scratch run of 6 handles, unmapped at the end
   * - host address 0, stride 0
     - rescale key. Row i, for i = 0 to V - 2, holds limb 0 at ``address + 2i * stride`` with every
       word -h 2^32 mod q_i, and limb 1 at ``address + (2i + 1) * stride`` with every word
       q_l^-1 mod q_i.
   * - immediate 0
     - h = floor(q_l / 2)
   * - immediate 1
     - bits [23:16] V, 2 to P, and bits [4:0] the index f of q_0 in the parameter block, zero
       unless special primes come first
   * - handle bases 3 to 7, host address 1, stride 1
     - not used

The key rows depend on the dropped prime, so software keeps one table per level. The sequence first
forms u = [h - c]_(q_l) in coefficient form, so that u - h is the centred remainder with its sign
changed. For every other prime q_i it lifts u with ``BCONV``, which multiplies by 2^64 mod q_i and
leaves a factor 2^32, adds the key limb -h 2^32, transforms, adds c 2^32 and multiplies by
q_l^-1 2^-32. It emits 8V - 4 micro-operations.

.. list-table::
   :header-rows: 1

   * - micro-operations
     - operands
   * - ``NTT_INV``
     - ``DST`` h2 (``CNT`` 1), ``SRC0`` h0 + 2V - 2, ``PIDX`` V - 1
   * - ``NEG``
     - ``DST`` and ``SRC0`` h2 (``CNT`` 1), ``PIDX`` V - 1
   * - ``SADD``
     - ``DST`` and ``SRC0`` h2 (``CNT`` 1), ``CNST`` immediate 0, ``PIDX`` V - 1
   * - for i = 0 to V - 2: ``KEY_LOAD``
     - ``DST`` h2 + 2 (``CNT`` 1), key row i, ``PIDX`` i
   * - and ``BCONV``, p = 0 and 1
     - ``DST`` h2 + 4 + p, ``SRC0`` h2 + p, ``SRC2`` h2 + 2, ``IMM`` V - 1, ``CNST`` 2^64 mod q_i
   * - and ``NTT_FWD``
     - ``DST`` and ``SRC0`` h2 + 4 (``CNT`` 1)
   * - and ``SMUL``
     - ``DST`` h1 + 2i, ``SRC0`` h0 + 2i (``CNT`` 1), ``CNST`` 2^64 mod q_i
   * - and ``ADD``
     - ``DST`` and ``SRC0`` h1 + 2i, ``SRC1`` h2 + 4 (``CNT`` 1)
   * - and ``MUL``, p = 0 and 1
     - ``DST`` and ``SRC0`` h1 + 2i + p, ``SRC1`` h2 + 3
   * - ``FREE``
     - h2 to h2 + 5

The limb operations of row i have ``PIDX`` f + i, and those on the dropped prime f + V - 1, which
is also the ``IMM`` of ``BCONV``. A loop count of zero (V = 1) faults with ``LMF_FAULT_PARAM``, and
f + V above P faults with ``LMF_FAULT_PARAM`` at the first operation on prime f + V - 1.

Modulus lowering
~~~~~~~~~~~~~~~~

``MOD_LOWER`` drops the primes of a ciphertext above level V, the CKKS level drop. The message and its
scale are unchanged, because c0 + c1 s modulo the smaller modulus still holds m + e. It copies the
pairs of primes 0 to V - 1 from h0 to h1 with one ``COPY`` per prime (``CNT`` 1, ``PIDX`` i), V
micro-operations in all.

.. list-table::
   :header-rows: 1

   * - operand
     - meaning
   * - handle base 0 (h0)
     - input, at least V limb pairs, evaluation form
   * - handle base 1 (h1)
     - output of V limb pairs. It may equal h0, and the pairs above V are then left for software to
       free.
   * - immediate 1
     - bits [23:16] V, 1 to P
   * - other operands
     - not used

BFV modulus switching
~~~~~~~~~~~~~~~~~~~~~

A ``MOD_LOWER`` descriptor naming sequence 14 switches a BFV ciphertext from Q to Q / q_l by
round(c / q_l), with q_l the last prime of its level. Over RNS this is exactly the arithmetic of
``RESCALE``, so the sequence is that of the rescale section with the same operands, key rows and
operation table. The plaintext scale floor(Q / t) becomes about floor(Q / (q_l t)), and the noise
becomes the old noise divided by q_l plus the rounding, at most (1 + ``|s|_1``) / 2 per coefficient.

BFV multiplication
~~~~~~~~~~~~~~~~~~

A ``CMULT`` descriptor naming sequence 23 multiplies two BFV ciphertexts (c0, c1) and (c0', c1') over
one prime Q = q0 and relinearizes the product. It is the multiply of Fan and Vercauteren ("Somewhat
Practical Fully Homomorphic Encryption"). The tensor d0 = c0 c0', d1 = c0 c1' + c1 c0' and
d2 = c1 c1' is taken on the integers from the centred lifts in ``[-h, h]`` for h = floor(q0 / 2). Each
coefficient d becomes round(t d / q0), and d2 is then switched from s^2 to s. The result is one limb pair
over q0 in evaluation form. It decrypts to the negacyclic product of the two plaintexts modulo t while
its noise stays below floor(q0 / t) / 2.

The job's parameter block lists q0, q1 and q2. q1 and q2 are the auxiliary primes that carry the tensor
beyond q0, and q1 is also the special prime of the relinearization. Primes after the first three are not
used.

.. list-table::
   :header-rows: 1

   * - operand
     - meaning
   * - handle bases 0 and 1 (h0, h1)
     - inputs, one limb pair each (c0 in h, c1 in h + 1), evaluation form, not changed
   * - handle base 2 (h2)
     - output limb pair. It must not overlap the inputs or the scratch run.
   * - handle base 3 (h3)
     - scratch run of 72 handles, unmapped at the end
   * - host address 0, stride 0
     - relinearization key, laid out as the ``KEYSWITCH`` key for one digit with T = 2, so prime 1 at
       limbs 0 and 1 and prime 0 at limbs 14 and 15
   * - host address 1, stride 1
     - conversion table of ``KEYSWITCH`` for q0 with the special prime q1, with the multiply limbs below
   * - immediate 0
     - plaintext modulus t
   * - immediate 1
     - h = floor(q0 / 2)
   * - handle bases 4 to 7
     - not used

The key rows encrypt P g_0 s^2 = q1 s^2 over q0 q1, in evaluation and Montgomery form as for
``KEYSWITCH``. Unlike the key of sequences 0, 18 and 19 they carry no factor 2^32, because d2 reaches the
switch without the factor 2^-32 of ``MUL``.

The parameters must meet two limits that the block does not check:

- t is 2 to q0 - 1, so that the rounded part of every word is a residue of q0.
- q1 q2 is above N q0 + 2. The quotient k = (d - [d]_q0) / q0 of a tensor coefficient is below
  N q0 / 2 + 1 in magnitude, and it is recovered exactly only inside ``[-H, H]`` for H = floor(q1 q2 / 2).

Not every pair of primes of the data organization meets the second limit. Two primes just above 2^20
do not, for example, at N = 65,536 with q0 near 2^31. The last scratch handle, h3 + 71, must be at
most 255. A parameter block with fewer than three primes faults with ``LMF_FAULT_PARAM`` at the first
operation on a missing prime.

The scaling splits every coefficient as d = [d]_q0 + q0 k, so that round(t d / q0) is
round(t [d]_q0 / q0) + t k exactly. The first term is ``RDIV`` of the residue with ``IMM`` = t. The
tensor is also formed modulo q1 and q2 from the lifted inputs, which gives k + H modulo each of them.
Mixed radix conversion returns k + H = x1 + q1 v with x1 = [k + H]_q1 and v = [(k + H - x1) q1^-1]_q2,
and both digits are lifted to q0 by ``BCONV``. Relinearization is the ``KEYSWITCH`` sequence for
dnum = 1, with d2 entering in coefficient form and (d0, d1) added before the final ``MAC`` pair as in
``CMULT``.

The multiply limbs are constant limbs (every word equal) that depend only on q0, q1 and q2. They sit in
limbs 2 to 10 of the conversion table, which key switching with T = 2 does not read.

.. list-table::
   :header-rows: 1

   * - limb n
     - prime
     - constant
   * - 2, 3
     - q1, q2
     - -h 2^32
   * - 4
     - q1
     - -q0 H 2^32
   * - 5
     - q1
     - q0^-1
   * - 6
     - q2
     - -q0 H 2^32
   * - 7
     - q2
     - -q0^-1 2^32
   * - 8
     - q2
     - -q1^-1
   * - 9
     - q0
     - -H q1^-1 2^32
   * - 10
     - q0
     - q1 2^32

The sequence emits 129 micro-operations. S stands for the scratch base h3, and p takes the values 1
and 2.

.. list-table::
   :header-rows: 1

   * - micro-operations
     - operands
   * - ``MUL``, ``MUL``, ``MAC``, ``MUL``
     - tensor modulo q0 into S + 40 to S + 42
   * - ``NTT_INV``, ``SMUL``
     - S + 40 (``CNT`` 2), ``CNST`` 2^64 mod q0, which leaves [d]_q0 in coefficient form
   * - ``NTT_INV`` twice, ``SADD``
     - the four input limbs into S + 43 to S + 46 as c + h, ``CNST`` immediate 1
   * - for q_p: ``KEY_LOAD``, ``BCONV`` four times
     - table limb p + 1 into S + 47, then the inputs lifted into S + 48 to S + 51 as c 2^32
   * - and ``NTT_FWD``, ``MUL``, ``MUL``, ``MAC``, ``MUL``, ``NTT_INV``, ``FREE``
     - tensor d 2^32 modulo q_p into S + 49 + 3p to S + 51 + 3p, coefficient form
   * - ``FREE``, ``KEY_LOAD`` three times
     - table limbs 4 to 10 into S + 58 to S + 64
   * - for each d: ``BCONV``, ``SUB``, ``MUL``
     - x1 = [k + H]_q1 in S + 65
   * - and ``BCONV``, ``SUB``, ``MUL``, ``BCONV``, ``MUL``
     - v in S + 66
   * - and ``BCONV``, ``MUL``, ``BCONV``, ``SMUL``
     - t k modulo q0 in S + 67, ``SMUL`` with ``CNST`` immediate 0
   * - and ``RDIV``, ``ADD``, ``FREE`` four times
     - round(t [d]_q0 / q0) in S + 68, the sum into S + 69 to S + 71
   * - ``FREE``, ``NTT_FWD``
     - d0 and d1 back to evaluation form
   * - for row r = 0 and 1 (prime 1 - r): ``KEY_LOAD`` twice, ``SUB``, ``BCONV``, ``MUL``,
       ``NTT_FWD``, ``MUL`` twice
     - key products of d2 into S + 21 + 14r and S + 22 + 14r, as in ``KEYSWITCH``
   * - ``FREE``, then ModDown
     - as the ``KEYSWITCH`` operations from the special prime onwards, with ``ADD`` of S + 69 and
       S + 70 to S + 11 (``CNT`` 1) before the ``MAC`` pair into h2
   * - ``FREE`` four times
     - the scratch run

With the inputs and the output the command holds at most 28 limbs at once. It streams 4 key limbs and 14
table limbs and transforms 29 limbs.

BFV multiplication over several primes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sequences 28 to 31 multiply two BFV ciphertexts over Q = q_0 ... q_(L-1) and relinearize the
product. We follow the full-RNS variant of Bajard, Eynard, Hasan and Zucca ("A Full RNS Variant of
FV like Somewhat Homomorphic Encryption Schemes", Section 4, homomorphic multiplication). The inputs
are extended to an auxiliary base by fast base conversion, the tensor is formed over Q and that base,
the scaling by t/Q is a fast floor in the auxiliary base, and the result returns to Q by the
Shenoy-Kumaresan-like conversion with a redundant prime m_sk. Every step is a fast base conversion,
which the block runs as ``BCONV`` followed by ``MUL`` or ``MAC`` with a constant limb. We took it
over the variant of Halevi, Polyakov and Shoup ("An Improved RNS Variant of the BFV Homomorphic
Encryption Scheme") because that one makes its conversions and its scaling exact with floating-point
sums of fractions, which the block has no unit for. We leave out the small Montgomery reduction
that BEHZ applies to the extended inputs. It needs one more prime and a centred lift, and without it
the condition on B below grows by about a factor L^2.

A sequence has at most three loops, so the multiply is a run of descriptors. Each product of two
input polynomials is scaled on its own and its work is freed before the next, so that a multiply at
L = 3 and N = 4,096 holds at most 29 limbs (1,856 pages at 16 lanes).

The job's parameter block lists the primes in this order. m_sk is also the special prime of the
relinearization, which is the ``KEYSWITCH`` of sequence 2 with dnum = L.

.. list-table::
   :header-rows: 1

   * - prime index
     - prime
   * - 0 to L - 1
     - q_0 to q_(L-1), the primes of Q
   * - L
     - m_sk
   * - L + 1 to 2L + 1
     - b_0 to b_L, the auxiliary base B

Software issues these descriptors for one multiply. The inputs are ciphertexts of L limb pairs in
evaluation form, and they are unmapped by the first step.

.. list-table::
   :header-rows: 1

   * - descriptor
     - operands
     - result
   * - ``CMULT`` 28
     - h0, h1 inputs, h2, h3 digit runs of 2L handles, h4 scratch of 3
     - fast conversion digits y_i = [c (Q/q_i)^-1]_(q_i) of c0 and c1 in coefficient form, c0 at
       h + i and c1 at h + L + i
   * - ``UOP`` ``KEY_LOAD`` of a zero limb, L + 1 times (``PIDX`` k)
     - an accumulator run R of L + 1 handles
     - R cleared
   * - ``CMULT`` 29 and 30, once for each product
     - h0 and h1 the digit runs of the two factors, h2 a floor run of L handles for 29 and R for 30,
       h3 scratch of 13 handles, h4 the floor run for 30
     - the scaled product added to R, uncorrected
   * - ``CMULT`` 31
     - h0 the run R, h3 scratch of 3 handles
     - the product over Q in evaluation form in R to R + L - 1, R + L unmapped
   * - ``KEYSWITCH`` 2, then ``UOP`` ``ADD`` 2L times
     - d2 run as input
     - the output pairs, d0 and d1 added prime by prime

The products are c0 c1' and c1 c0' into one run for d1, then c0 c0' for d0 and c1 c1' for d2. Each
run is cleared before its first product and corrected by sequence 31 after its last. The digit runs
of c0 and c0' can be freed once d0 is formed. Every step takes L from immediate 1 bits [23:16]. Its
constants come from one multiply table of constant limbs, whose parts are passed as host addresses
with the limb size as stride. The ``KEYSWITCH`` takes the relinearization key for s' = s^2 over the
first L + 1 primes and the conversion table of those primes, both as in the key switching section.

The arithmetic of one product d = a b follows. H = floor(Q/2).

- The digits lift each input to a~ = sum of y_i (Q/q_i) = a + u Q with 0 <= u < L.
- Sequence 29 forms d modulo q_i from the digits and writes y'_i = [(t d + H) (Q/q_i)^-1]_(q_i).
- Sequence 30 runs over the targets p_j = m_sk, b_0, ..., b_L. It extends both inputs and the floor
  digits to p_j, transforms, multiplies and returns to coefficient form. It then forms
  x = (t d + H - S) Q^-1 modulo p_j, with S the sum of y'_i (Q/q_i). S is [t d + H]_Q plus a multiple
  of Q below L Q, so x = round(t d / Q) - a for an integer a from 0 to L - 1, ties rounded up.
- With z = x (B/b)^-1 for each prime b of B, and z = -x B^-1 for m_sk, sequence 30 adds z (B/b) to
  the run over Q, and z b^-1 to the run's last handle, modulo m_sk. That handle then holds an integer
  g from 0 to L + 1, and the run holds x + g B over Q.
- Sequence 31 subtracts g B and transforms.

d1 is the sum of two products, and its two corrections add up to at most 2L + 2. The result decrypts
to the product of the plaintexts modulo t while its noise stays below floor(Q/t)/2.

The multiply table holds these constant limbs. The host addresses name its parts.

.. list-table::
   :header-rows: 1

   * - part, passed as
     - limb n of the part
     - constant, modulo the prime of the limb
   * - digits, host address 0 of 28
     - i
     - (Q/q_i)^-1 2^32
   * - product, host address 0 of 29
     - 2i, 2i + 1
     - t (Q/q_i) 2^64, H (Q/q_i)^-1
   * - weights, host address 0 of 30
     - 8i + j
     - (Q/q_i) modulo p_j
   * - targets, host address 1 of 30, and the zero limb of the clearing loads
     - 0 to 2
     - zero
   * -
     - 3 + 4j to 6 + 4j
     - -H, -Q^-1 2^32, t Q^-1 2^64, then (B/b)^-1 2^32 for b = p_j, or -B^-1 2^32 for j = 0
   * -
     - 11 + 4L + 8k + j, for k = 0 to L - 1 (q_k) and k = L (m_sk)
     - for j = 0: zero, and 1 for k = L. Otherwise B/p_j modulo q_k, and p_j^-1 modulo m_sk for
       k = L
   * - correction, host address 0 of 31
     - 2i, 2i + 1
     - zero, -B

The limits are these.

- L is 1 to 6. Sequence 30 addresses rows of 8 limbs, and ``KEYSWITCH`` takes dnum up to 6.
- The parameter block lists at least 2L + 2 primes. A block with fewer faults with
  ``LMF_FAULT_PARAM`` at the first operation on a missing prime, and L = 0 faults with
  ``LMF_FAULT_PARAM`` when the header of sequence 28 is read.
- t is 2 or more and below every prime of Q.
- B is above t N L^2 Q + L, so that every x lies in (-B, B). With 31-bit primes this holds while
  t N L^2 is below about 2^30.

The block does not check the last two limits. A parameter block that breaks them gives a product that
does not decrypt, and no fault. Software checks them when it builds the multiply table, as the
reference model does.

At L = 3 a multiply emits 1,436 micro-operations, of which 291 come from each product and 168 from
the key switch. It transforms 140 limbs and loads 463 key and constant limbs.

Modulus raising
~~~~~~~~~~~~~~~

``MOD_RAISE`` lifts a ciphertext of level 1 (prime q_0 alone) to every prime of the job, as the first
step of CKKS bootstrapping. Each coefficient is brought to coefficient form, lifted to its centred
representative in ``[-h, h]`` for h = floor(q_0 / 2), reduced modulo every prime and transformed. The
result decrypts modulo Q to m + e + q_0 I for a small integer polynomial I, with each coefficient of
I at most (1 + ``|s|_1``) / 2.

.. list-table::
   :header-rows: 1

   * - operand
     - meaning
   * - handle base 0 (h0)
     - input pair of prime 0, evaluation form
   * - handle base 1 (h1)
     - output of P limb pairs, evaluation form. It may equal h0.
   * - handle base 2 (h2)
     - scratch run of 3 handles, unmapped at the end
   * - host address 0, stride 0
     - raise key, limb i at ``address + i * stride`` with every word -h 2^32 mod q_i, for i = 0 to
       P - 1
   * - immediate 0
     - h = floor(q_0 / 2)
   * - immediate 1
     - the value 1, taken as ``CNST`` by the ``SMUL`` that removes the factor 2^32 left by ``BCONV``
   * - handle bases 3 to 7, host address 1, stride 1
     - not used

The sequence emits 5P + 3 micro-operations.

.. list-table::
   :header-rows: 1

   * - micro-operations
     - operands
   * - ``NTT_INV``
     - ``DST`` h2 (``CNT`` 1), ``SRC0`` h0, ``PIDX`` 0
   * - ``SADD``
     - ``DST`` and ``SRC0`` h2 (``CNT`` 1), ``CNST`` immediate 0, ``PIDX`` 0
   * - for i = 0 to P - 1: ``KEY_LOAD``
     - ``DST`` h2 + 2, key limb i, ``PIDX`` i
   * - and ``BCONV``, p = 0 and 1
     - ``DST`` h1 + 2i + p, ``SRC0`` h2 + p, ``SRC2`` h2 + 2, ``IMM`` 0, ``CNST`` 2^64 mod q_i
   * - and ``SMUL``
     - ``DST`` and ``SRC0`` h1 + 2i (``CNT`` 1), ``CNST`` immediate 1
   * - and ``NTT_FWD``
     - ``DST`` and ``SRC0`` h1 + 2i (``CNT`` 1)
   * - ``FREE``
     - h2 to h2 + 2

Key switching
~~~~~~~~~~~~~

``KEYSWITCH`` is hybrid RNS key switching of one polynomial d over Q = q_0 ... q_(L-1). Q is split
into dnum digits of alpha consecutive primes, so digit j has the modulus D_j = q_(j alpha) ...
q_(j alpha + alpha - 1) and L = alpha dnum. The k = alpha special primes p_0 ... p_(k-1) have the
product P, which is larger than every D_j. The job's parameter block lists the primes of Q followed
by the special primes, T = L + k primes in all, and p_s has prime index L + s. A ciphertext at a lower
level is switched in a job whose parameter block lists its own primes followed by the special primes,
with a key made for that level. Sequences 25 to 27 of the last section instead use one key at every
level.

The command returns (c0, c1) over Q with c0 + c1 s = d s' + e. The key row of digit j is a pair
(k0_j, k1_j) over Q P with k0_j + k1_j s = P g_j s' + e_j, where
g_j = (Q / D_j) [(Q / D_j)^-1]_(D_j). Relinearization is the case s' = s^2, and a rotation by X to X^k
is the case s' = s(X^k) after an automorphism of c1.

The command works in two steps, both in its microcode.

- Digit extension and key products. For each prime q_i of digit j the sequence forms
  y_i = [d (D_j / q_i)^-1]_(q_i) in coefficient form. For every prime t of Q and P it lifts each y_i
  with ``BCONV`` and sums y_i (D_j / q_i) mod q_t with ``MUL`` and ``MAC``. This is the integer
  d~_j = [d]_(D_j) + u_j D_j with 0 <= u_j < alpha, reduced modulo q_t. The multiple u_j D_j
  vanishes against P g_j modulo Q P. The sum is transformed, multiplied by the key row and
  accumulated into c over Q P. The digit's own primes take the same path and get back exactly d.
- ModDown. For every special prime the sequence forms y_s = [c (P / p_s)^-1]_(p_s) in coefficient
  form. For every prime q_i of Q it returns c P^-1 - sum of y_s p_s^-1 modulo q_i, which is
  (c - w) / P for the integer w = sum of y_s P / p_s in [0, k P). Each coefficient of c0 and c1 is
  therefore round(c / P) minus an integer from 0 to k.

The result decrypts to d s' plus the key noise sum of d~_j e_j divided by P, plus at most
k (1 + ``|s|_1``) from ModDown. Each d~_j lies in [0, alpha D_j).

One sequence serves each digit size, with k = alpha.

.. list-table::
   :header-rows: 1

   * - alpha and k
     - ``KEYSWITCH``
     - ``CMULT``
     - ``ROTATE``
     - largest dnum
     - largest L
   * - 1
     - 2
     - 0
     - 1
     - 6
     - 6
   * - 2
     - 16
     - 18
     - 20
     - 6
     - 12
   * - 3
     - 17
     - 19
     - 21
     - 3
     - 9

The limits come from the handle and table layouts below. dnum must be at most 6, because the
accumulator of one prime steps through 2 (dnum + 1) handles of a 14-handle row. L + k + 1 must be at
most 15, because a row of the conversion table holds k + 1 + L constants. The last scratch handle,
h + 14T + 2 dnum + 6 for the scratch base h, must be at most 255. A dnum of zero faults with
``LMF_FAULT_PARAM`` when the header is read, and a job with fewer than T primes faults with
``LMF_FAULT_PARAM`` at the first operation on prime T - 1. Primes after the first T are not used.

.. list-table::
   :header-rows: 1

   * - operand
     - meaning
   * - handle base 0 (h0)
     - input d, one limb per prime of Q in h0 + i, evaluation form
   * - handle base 1 (h1)
     - output of L limb pairs over Q, evaluation form. It must not overlap h0 or the scratch run.
   * - handle base 2 (h2)
     - scratch run of 14T + 2 dnum + 7 handles, unmapped at the end
   * - host address 0, stride 0
     - key, limb c of the row of digit j for prime t at ``address + (14 (T - 1 - t) + 2j + c) * stride``
   * - host address 1, stride 1
     - conversion table of the parameter set
   * - immediate 1
     - bits [23:16] dnum
   * - handle bases 3 to 7, immediate 0
     - not used

Key limbs are in evaluation form and in Montgomery form (k 2^32 mod q_t), because ``MAC`` multiplies by
2^-32. Limbs 2 dnum to 13 of each 14-limb key row are not read, so they can hold another key.

The conversion table holds constant limbs (every word of a limb equal). It depends only on the primes
and alpha, so software writes it once per parameter set, and the three commands share it. Limb n is
at ``address + n * stride``, and limbs not listed are not read.

.. list-table::
   :header-rows: 1

   * - limb n
     - constant, modulo the prime of the limb
   * - p, for a prime q_p of Q in digit j
     - (D_j / q_p)^-1 2^32
   * - L + s, for the special prime p_s
     - (P / p_s)^-1 2^32
   * - 16 + 15r + s, for s = 0 to k - 1, row r = T - 1 - i of a prime q_i of Q
     - -p_s^-1
   * - 16 + 15r + k, row r of a prime q_i of Q
     - P^-1 2^32
   * - 16 + 15r + k + 1 + i, for every prime q_i of Q, row r = T - 1 - t of any prime t
     - D_j / q_i for the digit j of q_i

The sequence emits these micro-operations. Rows are taken from r = 0, so the special primes come
first and the accumulators of the special primes sit at handles that do not depend on dnum. A(j, r)
stands for the pair h2 + 19 + 14r + 2j, and the accumulator of row r after the last digit is
A(dnum, r).

.. list-table::
   :header-rows: 1

   * - micro-operations
     - operands
   * - for j = 0 to dnum - 1, for i = j alpha + a, a = 0 to alpha - 1: ``KEY_LOAD``
     - ``DST`` h2 + 10, table limb i, ``PIDX`` i
   * - and ``NTT_INV``, ``MUL``
     - ``DST`` h2 + a, ``SRC0`` h0 + i, then times h2 + 10
   * - and for r = 0 to T - 1, prime t = T - 1 - r: ``KEY_LOAD``
     - ``DST`` h2 + 4 (``CNT`` 1), key row of digit j for prime t, ``PIDX`` t
   * - and ``KEY_LOAD``
     - ``DST`` h2 + 6 (``CNT`` alpha - 1), table limbs from 16 + 15r + k + 1 + j alpha
   * - and ``SUB``
     - ``DST`` A(0, r), ``SRC0`` and ``SRC1`` h2 + 4 (``CNT`` 1), a zero pair
   * - and for a = 0 to alpha - 1: ``BCONV``
     - ``DST`` h2 + 10, ``SRC0`` h2 + a, ``SRC2`` A(0, r), ``IMM`` j alpha + a, ``CNST`` 2^64 mod q_t
   * - and ``MUL`` for a = 0, ``MAC`` after
     - ``DST`` h2 + 11, ``SRC0`` h2 + 10, ``SRC1`` h2 + 6 + a, ``SRC2`` h2 + 11 for ``MAC``
   * - and ``NTT_FWD``
     - ``DST`` and ``SRC0`` h2 + 11
   * - and ``MAC``, c = 0 and 1
     - ``DST`` A(j + 1, r) + c, ``SRC0`` h2 + 11, ``SRC1`` h2 + 4 + c, ``SRC2`` A(j, r) + c
   * - and ``FREE``, twice
     - A(j, r), then A(0, r) (``CNT`` 1)
   * - ``FREE``
     - h2 to h2 + 7
   * - for s = 0 to k - 1, prime L + s, row k - 1 - s: ``KEY_LOAD``
     - ``DST`` h2 + 10, table limb L + s
   * - and ``NTT_INV``
     - ``DST`` h2 + 13 + 2s, ``SRC0`` A(dnum, k - 1 - s) (``CNT`` 1)
   * - and ``MUL``, c = 0 and 1, and ``FREE``
     - ``DST`` and ``SRC0`` h2 + 13 + 2s + c, ``SRC1`` h2 + 10, then A(dnum, k - 1 - s) freed
   * - for m = 0 to L - 1, prime i = L - 1 - m, row k + m: ``KEY_LOAD``
     - ``DST`` h2 + 6 (``CNT`` k), table limbs from 16 + 15 (k + m)
   * - and ``SUB``
     - ``DST`` h2 + 3, ``SRC0`` and ``SRC1`` h2 + 6, a zero limb
   * - and for s = 0 to k - 1, c = 0 and 1: ``BCONV``
     - ``DST`` h2 + 10, ``SRC0`` h2 + 13 + 2s + c, ``SRC2`` h2 + 3, ``IMM`` L + s, ``CNST`` 2^64 mod q_i
   * - and ``MUL`` for s = 0, ``MAC`` after
     - ``DST`` h2 + 11 + c, ``SRC0`` h2 + 10, ``SRC1`` h2 + 6 + s, ``SRC2`` h2 + 11 + c for ``MAC``
   * - and ``NTT_FWD``
     - ``DST`` and ``SRC0`` h2 + 11 (``CNT`` 1)
   * - and ``MAC``, c = 0 and 1
     - ``DST`` h1 + 2i + c, ``SRC0`` A(dnum, k + m) + c, ``SRC1`` h2 + 6 + k, ``SRC2`` h2 + 11 + c
   * - and ``FREE``
     - A(dnum, k + m) (``CNT`` 1)
   * - ``FREE``, three times
     - h2 to h2 + 18

The limb operations have the ``PIDX`` of the prime named in their row. The zero pair A(0, r) is
written again for every digit and freed at once, so that digit 0 starts the accumulator with the same
``MAC`` as the others. For digit 0 the two ``FREE`` operations name the same pair, and the second has
nothing to unmap.

The sequence emits dnum (3 alpha + T (2 alpha + 8)) + 5 alpha + L (4 alpha + 6) + 4 micro-operations:
168 for L = 3 with dnum = 3, 226 for L = 4 with dnum = 2, and 166 for L = 3 with dnum = 1. It
streams 2 dnum T key limbs and L + k + dnum T alpha + L (k + 1) table limbs, and transforms
3L + dnum T + 2k limbs. The digit's own primes go through the conversion like the others, which costs
alpha transforms per digit more than the least possible, and keeps one loop body for every prime.

Ciphertext multiplication
~~~~~~~~~~~~~~~~~~~~~~~~~

``CMULT`` multiplies two ciphertexts (c0, c1) and (c0', c1') of L primes and relinearizes the product
with the key switching of the previous section. It returns (d0, d1) plus the switch of d2 over Q, for
d0 = c0 c0', d1 = c0 c1' + c1 c0' and d2 = c1 c1'. The result decrypts to the product of the
messages at the product of the scales, and a CKKS job follows it with the usual ``RESCALE`` by
q_(L-1).

The digit loop forms d2 for each prime of the digit with ``MUL`` before its ``NTT_INV``, so d2 carries
the factor 2^-32 of ``MUL``. The relinearization key carries a factor 2^32 to take it out, so its rows
encrypt 2^32 P g_j s^2. The ModDown loop forms d0 and d1 of its prime with ``MUL``, ``MUL`` and
``MAC``, multiplies them by 2^32 with ``SMUL`` (``CNST`` 2^64 mod q_i, ``CNT`` 1) and adds them to
h3 + 11 with ``ADD`` (``CNT`` 1) before the two final ``MAC`` operations.

.. list-table::
   :header-rows: 1

   * - operand
     - meaning
   * - handle bases 0 and 1 (h0, h1)
     - inputs of L limb pairs each, evaluation form
   * - handle base 2 (h2)
     - output of L limb pairs over Q, evaluation form. It must not overlap the inputs or the scratch
       run.
   * - handle base 3 (h3)
     - scratch run as for ``KEYSWITCH``, with h3 for h2
   * - host address 0, stride 0
     - relinearization key, laid out as the key of ``KEYSWITCH``
   * - host address 1, stride 1
     - conversion table
   * - immediate 1
     - bits [23:16] dnum
   * - handle bases 4 to 7, immediate 0
     - not used

The micro-operations are those of ``KEYSWITCH`` with h3 for h2 and h2 for h1, with the ``MUL`` of
d2 = (h0 + 2i + 1)(h1 + 2i + 1) into h3 + a ahead of each ``NTT_INV``, whose source is then h3 + a,
and with the five operations above ahead of the final ``MAC`` pair. The limits are those of
``KEYSWITCH``. The sequence emits dnum (4 alpha + T (2 alpha + 8)) + 5 alpha + L (4 alpha + 11) + 4
micro-operations (186 for L = 3 with dnum = 3, 250 for L = 4 with dnum = 2).

Rotation
~~~~~~~~

``ROTATE`` applies the automorphism X to X^k to a ciphertext of L primes and switches the key
s(X^k) back to s. For CKKS, k = 5^r mod 2N rotates the slots by r, and k = 2N - 1 conjugates
them. It returns (c0(X^k), 0) plus the switch of c1(X^k) over Q.

.. list-table::
   :header-rows: 1

   * - operand
     - meaning
   * - handle base 0 (h0)
     - input of L limb pairs, evaluation form
   * - handle base 2 (h2)
     - output of L limb pairs over Q, evaluation form. It must not overlap the input or the scratch
       run.
   * - handle base 3 (h3)
     - scratch run as for ``KEYSWITCH``, with h3 for h2
   * - host address 0, stride 0
     - rotation key for s(X^k), laid out as the key of ``KEYSWITCH``
   * - host address 1, stride 1
     - conversion table
   * - immediate 0
     - the Galois element k, odd and below 2N
   * - immediate 1
     - bits [23:16] dnum
   * - handle bases 1 and 4 to 7
     - not used

The micro-operations are those of ``KEYSWITCH`` with h3 for h2 and h2 for h1, with ``AUTO_EVAL`` of
h0 + 2i + 1 into h3 + a (``IMM`` k) ahead of each ``NTT_INV``, whose source is then h3 + a, and with
``AUTO_EVAL`` of h0 + 2i into h3 + 4 and an ``ADD`` of it to h3 + 11 ahead of the final ``MAC``
pair. The limits are those of ``KEYSWITCH``. The sequence emits
dnum (4 alpha + T (2 alpha + 8)) + 5 alpha + L (4 alpha + 8) + 4 micro-operations (177 for L = 3 with
dnum = 3, 238 for L = 4 with dnum = 2).

Key switching at every level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A CKKS program keeps one switching key per purpose, made for the whole of Q = q_0 ... q_(L-1), and
uses it at every level l from L down to 1 as rescaling drops primes. Sequences 25, 26 and 27 do
this for digits of alpha = 2 primes with k = 2 special primes. Another alpha or k takes its own
sequence of the same shape with its constants changed, and the layouts below hold for any k. The parameter block lists the special
primes first and then the primes of Q, so block index t is p_t for t < k and q_(t-k) above, and the
primes of level l are the first k + l of the block. Prime i of a ciphertext has ``PIDX`` k + i, and
``RESCALE`` and the software's own ``LOAD`` and ``STORE`` take that offset (``RESCALE`` through
bits [4:0] of immediate 1).

The key keeps the digits of Q, D_j = q_(j alpha) ... q_(j alpha + alpha - 1), the last one shorter
when alpha does not divide L. At level l the digits are cut at l primes, so there are
dnum_l = ceil(l / alpha) of them and the last may hold fewer than alpha primes. The digit extension
still uses the weights of the whole D_j. For each kept prime q_i of digit j the sequence forms
y_i = [d (D_j / q_i)^-1]_(q_i), and the sum of y_i (D_j / q_i) is an integer that equals d modulo every
kept prime of the digit, is zero modulo its dropped primes and lies in [0, alpha D_j). The key's
g_j is 1 modulo the primes of D_j and 0 modulo the other primes of Q, so the key rows, reduced to
the primes of the level, switch exactly as at the top level. The result decrypts to d s' plus the
key noise of the kept digits over P and at most k (1 + ``|s|_1``) from ModDown, and the key and the
conversion table are the same at every level.

The sequences take dnum_l as V and k + l as the bound B. The digit loop runs dnum_l times and the
row loop k + alpha dnum_l times, and every entry of a prime at block index B or above is guarded, so
the primes missing from a cut digit and their rows are dropped. A cut digit therefore costs its
dropped entries' passes through the expander and nothing else.

.. list-table::
   :header-rows: 1

   * - operand of sequence 25
     - meaning
   * - handle base 0 (h0)
     - input d of level l, limb i in h0 + i with ``PIDX`` k + i, evaluation form
   * - handle base 1 (h1)
     - output of l limb pairs over the primes of the level, evaluation form. It must not overlap
       h0 or the scratch run.
   * - handle base 2 (h2)
     - scratch run up to h2 + 14 (k + alpha dnum_l) + 2 dnum_l + 6, unmapped at the end
   * - host address 0, stride 0
     - key, limb c of digit j for block prime t at ``address + (14 t + 2j + c) * stride``
   * - host address 1, stride 1
     - conversion table of the parameter set
   * - immediate 1
     - bits [23:16] dnum_l, bits [31:24] k + l
   * - handle bases 3 to 7, immediate 0
     - not used

``CMULT`` (26) and ``ROTATE`` (27) take the operands of sequences 18 and 20 with this immediate 1,
the same key layout and ``PIDX`` k + i for prime i of their inputs. Their relinearization key carries
the factor 2^32 as before.

The conversion table holds constant limbs at ``address + n * stride``. It depends only on the primes
of the block and alpha, so one table serves every level and the three commands.

.. list-table::
   :header-rows: 1

   * - limb n
     - constant, modulo the prime of the limb
   * - t, for a special prime p_t
     - (P / p_t)^-1 2^32
   * - t, for the prime q_i at block index t, in digit j
     - (D_j / q_i)^-1 2^32
   * - 16 + 15t + s, for s = 0 to k - 1, row of the prime q_i at block index t
     - -p_s^-1
   * - 16 + 15t + k, row of the prime q_i at block index t
     - P^-1 2^32
   * - 16 + 15t + k + 1 + i, for every prime q_i of Q, row of any block prime t
     - D_j / q_i for the digit j of q_i

The layouts limit the parameter set. A key row holds 14 limbs, so 2 dnum must be at most 14, and a
table row holds 15 constants, so k + 1 + L must be at most 15, which gives L up to 12 here. The
accumulator of a row steps through 2 (dnum + 1) handles of its 14, so dnum is at most 6.

The block checks these, each with ``LMF_FAULT_PARAM`` unless stated otherwise:

- dnum_l of zero, when the header is read;
- a block of fewer than k + alpha dnum_l primes with B above its prime count P, at the first
  operation on prime P;
- a handle of the scratch run past 255, with ``LMF_FAULT_HANDLE``;
- key and table addresses against the read window, with ``LMF_FAULT_ADDR``.

It does not check that dnum_l is ceil(l / alpha) for l = B - k, that the block lists the special
primes first, that P exceeds every D_j, or the key and table contents. A dnum_l that is too small
leaves primes of the level out of the switch and returns a wrong result without a fault. One that
is too large makes the sequence read limbs past the input, so the result is wrong or the context
faults on a handle that is not mapped.

The 2,048 pages of the full-size scratchpad bound the level as well. The table gives the largest L
for which a command fits with its own inputs and outputs mapped and nothing else, from the page
count of the model's one-operation-at-a-time schedule. The limits above cap L at 12. With the inputs,
the output and the scratch run in separate handle runs, the 256 handles cap ``CMULT`` and ``ROTATE``
at 10.

.. list-table::
   :header-rows: 1

   * - N
     - ``KEYSWITCH``
     - ``CMULT``
     - ``ROTATE``
   * - 1,024 to 16,384
     - 12 (dnum 6)
     - 10 (dnum 5)
     - 10 (dnum 5)
   * - 32,768
     - 12 (dnum 6)
     - 7 (dnum 4)
     - 10 (dnum 5)
   * - 65,536
     - 5 (dnum 3)
     - 2 (dnum 1)
     - 4 (dnum 2)
