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
reset value is the value driven while ``rst_n`` is low and in the first cycle after it.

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

Every other output is zero during reset.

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

Reduced values are used only for layout runs. At full size a page is 4 KB and the scratchpad is 8 MB.

AXI masters
~~~~~~~~~~~

Both masters issue only INCR bursts of 64-byte beats (``axsize`` 6, ``axburst`` 1) with ``axlen`` at most
15, ``axcache`` 3 and ``axprot`` 0. A burst never crosses a 4 KB boundary. Write strobes are all ones.

- The data master keeps at most 32 data bursts in flight on IDs 0 to 31 and at most 4 ring bursts
  (descriptors, parameter blocks, completion records) on IDs 32 to 35.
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
     - error responses on data bursts
   * - 7
     - key and twiddle streamer
     - error responses, uncorrectable buffer words
   * - 8 to 11
     - MAU, NTT, permutation, scaling
     - residue and write-port check failures, first and second
   * - 12
     - reliability unit
     - watchdog expiries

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

(see the micro-operation section)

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

(see the sequence store section)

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

The twiddle table format and length are given in the NTT section.

(see the NTT section)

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
   free pool, and the completion record is written. The job is complete when the record's write response
   has arrived. Only then can the context's next JOB_BEGIN join the admission queue.

Arrival is the cycle in which a checked JOB_BEGIN enters the queue. A context's next JOB_BEGIN is not
checked before its previous job is complete, so a queued follow-up job of a busy context never blocks
another context. Two JOB_BEGINs that arrive in the same cycle are queued in either order.

Quota rejection
~~~~~~~~~~~~~~~

A rejected job writes its completion record at once with status QUOTA and fault code
``LMF_FAULT_QUOTA``, and raises its ``DONE`` interrupt bit. The context then drops the job's descriptors
up to and including its JOB_END (state SKIP) without checking them and is IDLE again. It does not need a
fault clear. A job that declared less than it uses is not rejected but faults with ``LMF_FAULT_QUOTA``
when an allocation cannot fit with nothing of the context in flight.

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
record's write response arrives with OKAY. The interrupt status bit is set one cycle later.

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

A halt bit stops its context at the next descriptor. While it is set the context starts no descriptor
fetch, passes no descriptor to the expander, takes no JOB_BEGIN and starts no parameter fetch. A fetch
already in flight completes and its descriptors are kept. A job in the admission queue keeps its place
and can be admitted, but its parameter fetch waits. Records that become due are still written, and work
already passed to the expander runs to its end.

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

A write of 1 to ``ABORT`` runs the same sequence with ``LMF_FAULT_ABORT``. It is accepted in states IDLE
to END and SKIP, also with no job, and ignored in KILL and FAULTED. Each accepted abort gives exactly one
fault record.

A second fault of a context already in KILL or FAULTED adds an error log entry and nothing else. The
record carries the first fault's code.

When ``STATUS.FATAL`` is set, admission stops. Running jobs may complete. Software resets the block.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - doorbell written during KILL or FAULTED
     - ``RING_TAIL`` takes the value, nothing is fetched, and the descriptors are dropped by the fault
       clear
   * - abort of a job whose JOB_END retires before the abort reaches the context, or in the same
       cycle
     - the job completes with an OK record, then the abort gives a fault record
   * - abort of a job whose JOB_END has not retired
     - one fault record with ``LMF_FAULT_ABORT``, no OK record
   * - fault against JOB_END
     - as for an abort: an OK record first if JOB_END retired before the fault reached the context or
       in the same cycle, otherwise only the fault record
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
