Unit boundaries
===============

This note fixes the ports between the units of ``lmf_top``. Every unit has one top module named in the
table below, and every signal that crosses a unit boundary is listed here. Widths in capitals are the
macros of ``rtl/include/lmf_defs.vh`` without their ``LMF_`` prefix. ``LANES`` and ``PAGES`` are
parameters of ``lmf_top`` passed down unchanged, and ``MAU_EXTRA_STAGES`` of ``lmf_top`` becomes
``LANE_EXTRA_STAGES`` of ``lmf_mau_top``. All ports are synchronous to ``clk`` and every unit
takes ``clk`` and ``rst_n``. Control outputs are registered or come from registered state plus at most
one level of decode, so a unit can be timed on its own.

.. list-table::
   :header-rows: 1

   * - unit
     - top module
     - parameters
   * - host interface
     - ``lmf_host_top``
     - none
   * - context manager
     - ``lmf_ctx_top``
     - none
   * - command expander
     - ``lmf_cmd_top``
     - none
   * - dependency scoreboard and issue
     - ``lmf_sb_top``
     - none
   * - polynomial memory manager
     - ``lmf_mmu_top``
     - ``PAGES``
   * - banked scratchpad
     - ``lmf_spm_top``
     - ``LANES``, ``PAGES``
   * - data DMA
     - ``lmf_dma_top``
     - ``LANES``
   * - key and twiddle streamer
     - ``lmf_key_top``
     - ``LANES``
   * - modular arithmetic unit
     - ``lmf_mau_top``
     - ``LANES``, ``LANE_EXTRA_STAGES``
   * - NTT unit
     - ``lmf_ntt_top``
     - ``LANES``
   * - permutation unit
     - ``lmf_perm_top``
     - ``LANES``
   * - scaling and decomposition unit
     - ``lmf_scale_top``
     - ``LANES``
   * - reliability unit
     - ``lmf_rel_top``
     - none

Handshakes
----------

A ``valid``/``ready`` pair transfers in every cycle in which both are high. ``valid`` must not depend
combinationally on ``ready``, and a payload is held stable while ``valid`` is high and ``ready`` is low.
A port with ``valid`` and no ``ready`` is a pulse that the receiver must always take. Every handshake in
this note has a bound checker in ``dv/sva`` that asserts these rules.

Micro-operation flow
--------------------

The expander dispatches micro-operations to the scoreboard in program order per context. The scoreboard
binds every operand at dispatch (in program order, so a reader always names the version written by the
youngest older writer of its handle), then issues ready entries to the execution units out of order.

Binding at dispatch replaces the write-after-read wait of the plan. A reader holds a reference to its
source version from dispatch, so a younger writer, which always writes a new version into fresh pages, can
never take a version away from it. The scoreboard still orders writers of one handle (write after write)
so that handles move to their new versions in program order.

Dispatch (``lmf_cmd_top`` to ``lmf_sb_top``)

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``disp_valid``
     - cmd to sb
     - 1
     - a micro-operation is offered
   * - ``disp_ready``
     - sb to cmd
     - 1
     - the scoreboard takes it
   * - ``disp_uop``
     - cmd to sb
     - ``UOP_W``
     - the micro-operation (fields below)
   * - ``sb_ctx_credit``
     - sb to cmd
     - ``CTXS``
     - bit c is high while context c holds fewer than ``CTX_CREDIT`` window entries

Micro-operation fields (``LMF_UOP_*`` macros)

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``CTX``
     - 4
     - owning context
   * - ``OP``
     - 8
     - opcode, unit kind in bits 7 to 4
   * - ``CNT``
     - 3
     - number of limbs in each operand run, minus one
   * - ``LOGN``
     - 5
     - log2 of the degree, 10 to 16
   * - ``DST``, ``SRC0``, ``SRC1``, ``SRC2``
     - 8 each
     - first handle of each operand run
   * - ``PIDX``
     - 4
     - prime index in the context's parameter set
   * - ``Q``
     - 32
     - the prime
   * - ``QINV``
     - 32
     - -q^-1 mod 2^32
   * - ``MU``
     - 64
     - floor(2^64 / q)
   * - ``CNST``
     - 32
     - constant operand in Montgomery form (scalar, base-conversion constant, N^-1)
   * - ``IMM``
     - 32
     - immediate (automorphism exponent, monomial exponent, sample index, multiplier, decomposition
       base and levels)
   * - ``ADDR``
     - 48
     - host byte address (LOAD, STORE, KEY_LOAD, twiddle table of NTT operations)
   * - ``STRIDE``
     - 32
     - host byte distance between limbs of a run
   * - ``QRES``, ``MRES``, ``CRES``, ``IRES``
     - 7 each
     - ``Q``, ``MU``, ``CNST`` and ``IMM`` modulo 127, formed by the expander (zero where the field is
       zero); a unit that holds one of these constants fails the operation with ``ST_RESIDUE`` when
       the held value no longer matches

Operands of each opcode. Every operand is a run of ``CNT+1`` consecutive handles unless the table says
one. A page count is ``2^LOGN / (4*LANES)`` pages per limb at the configured lane count (one page at full
size and N = 1,024). The reservation charge of a writer is its destination pages plus its scratch pages.

.. list-table::
   :header-rows: 1

   * - opcodes
     - reads
     - writes
     - scratch
   * - ``ADD``, ``SUB``, ``MUL``
     - ``SRC0``, ``SRC1``
     - ``DST``
     - none
   * - ``NEG``, ``SMUL``, ``COPY``, ``SADD``
     - ``SRC0``
     - ``DST``
     - none
   * - ``MAC``
     - ``SRC0``, ``SRC1``, ``SRC2``
     - ``DST``
     - none
   * - ``MAC_BROADCAST``
     - ``SRC0`` (one handle), ``SRC1``, ``SRC2``
     - ``DST``
     - none
   * - ``BCONV``
     - ``SRC0`` (one handle, of prime ``IMM[3:0]``), ``SRC2`` (one handle)
     - ``DST`` (one handle)
     - none
   * - ``NTT_FWD``, ``NTT_INV``
     - ``SRC0``
     - ``DST``
     - one limb per destination limb
   * - ``AUTO_EVAL``, ``AUTO_COEF``, ``MONO``, ``MONO_SUB``
     - ``SRC0``
     - ``DST``
     - none
   * - ``MONO_INDIRECT``, ``MONO_SUB_INDIRECT``
     - ``SRC0``, ``SRC1`` (one handle)
     - ``DST``
     - none
   * - ``EXTRACT``
     - ``SRC0`` (one handle)
     - ``DST`` (one handle)
     - none
   * - ``DECOMP``
     - ``SRC0`` (one handle)
     - ``DST``, a run of ``CNT+1`` digit limbs (``CNT+1`` is the number of levels)
     - none
   * - ``RDIV``
     - ``SRC0``
     - ``DST``
     - none
   * - ``QREM``
     - ``SRC0`` (one handle)
     - ``DST`` and ``DST+1`` (``CNT`` is 1)
     - none
   * - ``LOAD``, ``KEY_LOAD``
     - none
     - ``DST``
     - none
   * - ``STORE``
     - ``SRC0``
     - none
     - none
   * - ``FREE``
     - none
     - ``DST`` (unmapped at retire)
     - none
   * - ``FENCE``, ``JOB_END``, ``NOP``
     - none
     - none
     - none

A source must be mapped, and its degree must equal ``LOGN``. Its prime index must equal ``PIDX``, except
the ``SRC0`` of ``BCONV``, whose prime index is ``IMM[3:0]``. A violation is reported by ``bind_err``, and
the scoreboard faults the context with the code in ``bind_err_code``. A source limb with no version gives
``FAULT_UNMAPPED``, even when another limb of the same micro-operation has a degree or prime mismatch, and
a mismatch alone gives ``FAULT_PARAM``. A destination takes the degree and prime index of the
micro-operation.

Issue (``lmf_sb_top`` to each execution unit). The scoreboard has one issue port per unit kind:
``mau``, ``ntt``, ``perm``, ``scale``, ``dma`` and ``key``. Port names below are prefixed with the kind
(for example ``mau_iss_valid``).

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``iss_valid``
     - sb to unit
     - 1
     - a micro-operation is issued
   * - ``iss_ready``
     - unit to sb
     - 1
     - the unit takes it (the NTT unit takes one queued operation behind the running one)
   * - ``iss_uop``
     - sb to unit
     - ``UOP_W``
     - the micro-operation
   * - ``iss_tag``
     - sb to unit
     - ``TAG_W``
     - window slot, used in translation requests and in the completion
   * - ``iss_retry``
     - sb to unit
     - 1
     - this is the single reissue after a retryable failure
   * - ``cpl_valid``
     - unit to sb
     - 1
     - pulse, an issued operation has finished
   * - ``cpl_tag``
     - unit to sb
     - ``TAG_W``
     - its window slot
   * - ``cpl_status``
     - unit to sb
     - ``STATUS_W``
     - ``ST_CLEAN``, ``ST_RESIDUE``, ``ST_UNCORR``, ``ST_BUSERR``, ``ST_ABORTED``, ``ST_ADDR`` or
       ``ST_TWIDDLE``

An offer is held until the unit takes it, with one exception. While ``kill_valid`` names the offered
context, the scoreboard withdraws the offer in any cycle in which ``iss_ready`` is low, because a unit
busy with other contexts' work could otherwise hold the kill for thousands of cycles. A unit must
therefore take an operation only in a cycle with both ``iss_valid`` and ``iss_ready`` high, and must
not compute ``iss_ready`` from ``iss_valid``. Every unit does so, with ``iss_ready`` taken from a
register.

``ST_RESIDUE`` and ``ST_TWIDDLE`` are the retryable statuses. A unit reports ``ST_RESIDUE`` for a
residue check failure, a write-port recheck failure and an uncorrectable word in a key buffer half.
The NTT unit reports ``ST_TWIDDLE`` for an uncorrectable word read from a twiddle slot. The first
retryable status of an entry makes the scoreboard reissue it to the same unit kind with ``iss_retry``
high, keeping its slot, hazard position and every binding. A second one, and every other status except
``ST_CLEAN``, retires the entry and faults the context. The fault code follows the status of the
failing reissue, so ``ST_TWIDDLE`` gives ``FAULT_TWIDDLE`` and ``ST_RESIDUE`` gives ``FAULT_RESIDUE``,
whatever the first failure was.

Binding, retire and reservation (``lmf_sb_top`` and ``lmf_mmu_top``)

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``bind_valid``
     - sb to mmu
     - 1
     - bind the operands of a newly dispatched entry
   * - ``bind_ready``
     - mmu to sb
     - 1
     - the entry is taken, registered (low while four entries wait behind the one being stepped)
   * - ``bind_tag``
     - sb to mmu
     - ``TAG_W``
     - the entry's slot
   * - ``bind_uop``
     - sb to mmu
     - ``UOP_W``
     - the micro-operation
   * - ``bound_valid``
     - mmu to sb
     - 1
     - pulse, the binding of one taken entry is complete, in the order the entries were taken
   * - ``bound_tag``
     - mmu to sb
     - ``TAG_W``
     - with ``bound_valid``, the entry's slot
   * - ``bind_err``
     - mmu to sb
     - 1
     - with ``bound_valid``: a source handle has no version or a degree or prime mismatch, so the
       entry retires with a fault and binds nothing
   * - ``bind_err_code``
     - mmu to sb
     - ``FAULT_W``
     - with ``bind_err``, ``FAULT_UNMAPPED`` or ``FAULT_PARAM``
   * - ``rsv_req_valid``
     - sb to mmu
     - 1
     - ask to charge a writer's destination and scratch pages to its context
   * - ``rsv_req_ready``
     - mmu to sb
     - 1
     - request taken
   * - ``rsv_req_tag``
     - sb to mmu
     - ``TAG_W``
     - the writer's slot
   * - ``rsv_rsp_valid``
     - mmu to sb
     - 1
     - pulse, the answer for the oldest open request
   * - ``rsv_rsp_fit``
     - mmu to sb
     - 1
     - the pages were charged and the writer may issue; low means it does not fit now
   * - ``ret_valid``
     - sb to mmu
     - 1
     - pulse, an entry retired
   * - ``ret_tag``
     - sb to mmu
     - ``TAG_W``
     - its slot
   * - ``ret_commit``
     - sb to mmu
     - 1
     - clean retire: every destination handle moves to its new version and the version's pages get the
       committed bit; low discards the new versions

The scoreboard may send the next entry in the cycle after a transfer, before the first one is bound,
and must not ask for pages, issue or retire an entry before its ``bound_valid``. With nothing to bind
an entry is taken in every cycle. With limbs the memory manager sends one control step per limb per
cycle, and the next entry's first step follows the last step of the one before. ``bound_valid``
comes 4 cycles after the last step is taken by the control pipeline's bind lane, and 5 cycles after the entry
is taken when it has nothing to bind.

At ``ret_valid`` the memory manager drops every reference that the entry held (sources, scratch and the
in-flight reference of each destination). FREE is bound like a writer whose new version is "no
version", so its clean retire unmaps the handle. JOB_END and FENCE bind nothing.

Translation (each execution unit and ``lmf_mmu_top``). Port ``XLT_P_*`` of the memory manager serves
one unit. The unit keeps the returned block as its TLB entry for that stream.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``xlt_req_valid``
     - unit to mmu
     - 1
     - translation request
   * - ``xlt_req_ready``
     - mmu to unit
     - 1
     - request taken
   * - ``xlt_req_tag``
     - unit to mmu
     - ``TAG_W``
     - window slot of the operation
   * - ``xlt_req_opnd``
     - unit to mmu
     - ``OPND_W``
     - ``OPND_SRC0``, ``OPND_SRC1``, ``OPND_SRC2``, ``OPND_DST`` or ``OPND_SCRATCH``
   * - ``xlt_req_limb``
     - unit to mmu
     - ``CNT_W``
     - limb within the operand run
   * - ``xlt_req_block``
     - unit to mmu
     - ``BLOCK_IDX_W``
     - page-list block within the limb (page index divided by 8); at full size only 0 to 7 occur
   * - ``xlt_rsp_valid``
     - mmu to unit
     - 1
     - pulse, answer to the oldest open request of this port
   * - ``xlt_rsp_pages``
     - mmu to unit
     - 8 x ``PAGE_W``
     - page numbers of the block, page 0 in the low bits; unused entries of a short limb are zero
   * - ``xlt_rsp_err``
     - mmu to unit
     - 1
     - the request named no bound version, or a control-table double error

A request for a destination or scratch block allocates the block's pages on its first translation and
returns the same pages on every later one, including those of a reissue. Allocation never waits, because
the writer's pages were charged to its context's reservation before it issued.

Scratchpad access
-----------------

The scratchpad has ``SPM_PORTS`` request ports, numbered by ``SPM_P_*``. Each port carries a flat vector
per field, port p in bits ``[p*W +: W]``. A row address is a page number and a bank, and the bank of row
j of a limb is ``j mod 4``. A request is accepted when its bank grants it. Read data comes back exactly
``SPM_RD_LATENCY`` cycles after the accepting cycle, with no backpressure, so a requester asks only when it
has room for the data (its credit). The write-port check result comes back ``SPM_WR_LATENCY`` cycles after
the accepting cycle.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width per port
     - meaning
   * - ``spm_req_valid``
     - unit to spm
     - 1
     - request
   * - ``spm_req_ready``
     - spm to unit
     - 1
     - granted this cycle
   * - ``spm_req_write``
     - unit to spm
     - 1
     - write (fixed per port: the ``_WR`` ports write, the ``_RD`` ports read)
   * - ``spm_req_bank``
     - unit to spm
     - ``BANK_W``
     - bank
   * - ``spm_req_page``
     - unit to spm
     - ``PAGE_W``
     - page, common to every lane
   * - ``spm_req_wen``
     - unit to spm
     - ``LANES``
     - per-lane write enable
   * - ``spm_req_wdata``
     - unit to spm
     - ``LANES`` x 40
     - per lane: data in bits 31 to 0, residue in 38 to 32, poison in 39
   * - ``spm_rsp_valid``
     - spm to unit
     - 1
     - pulse, read data of the request accepted ``SPM_RD_LATENCY`` cycles ago
   * - ``spm_rsp_rdata``
     - spm to unit
     - ``LANES`` x 40
     - corrected data, its residue formed in the decoder's cycle, poison set for an uncorrectable word
       (whose residue then has bit 0 inverted)
   * - ``spm_wr_err``
     - spm to unit
     - 1
     - pulse, a lane without poison did not match its carried residue, or a lane with poison did, so
       the write was done but the operation must report ``ST_RESIDUE``

The permutation unit's write port also has ``perm_wr_lane_page`` (``LANES`` x ``PAGE_W``), one page per
lane within the requested bank, used instead of ``spm_req_page`` for that port.

A word written with its poison bit set is stored as poison (the codeword with all seven check bits
inverted), also when it raises ``spm_wr_err``. A unit that writes a poisoned result reports
``ST_UNCORR``, which ranks above that failure. A word read as poison comes back with its poison bit
set, and every unit passes poison from a source lane to the result lane it feeds.

Other scratchpad signals

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``spm_init_done``
     - spm to host, ctx
     - 1
     - every word has been zeroed since reset; requests wait until then
   * - ``spm_evt_corrected``
     - spm to rel
     - 1
     - pulse per cycle in which at least one single error was corrected on a read
   * - ``scrub_err_valid``
     - spm to rel
     - 1
     - pulse, the patrol scrubber found an uncorrectable word
   * - ``scrub_err_page``
     - spm to rel
     - ``PAGE_W``
     - its page

Streamer ports
--------------

Twiddle service (``lmf_ntt_top`` and ``lmf_key_top``). Tables are described in the NTT section of the
interface specification. A request names a table, and the streamer answers with the slot that will hold
it, filling the slot if its tag does not match.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``tw_req_valid``, ``tw_req_ready``
     - ntt to key, key to ntt
     - 1
     - table request
   * - ``tw_req_ctx``
     - ntt to key
     - ``CTX_W``
     - context of the operation, which the slot is bound to
   * - ``tw_req_addr``
     - ntt to key
     - ``ADDR_W``
     - host address of the table
   * - ``tw_req_beats``
     - ntt to key
     - 8
     - table length in 64-byte beats, at most 192
   * - ``tw_req_q``
     - ntt to key
     - 32
     - prime, part of the tag
   * - ``tw_req_logn``
     - ntt to key
     - ``LOGN_W``
     - degree, part of the tag
   * - ``tw_rsp_valid``
     - key to ntt
     - 1
     - pulse, the slot for the oldest open request
   * - ``tw_rsp_slot``
     - key to ntt
     - 1
     - slot number
   * - ``tw_slot_ready``
     - key to ntt
     - 2
     - level, the slot holds a clean complete fill
   * - ``tw_slot_err``
     - key to ntt
     - 2
     - level until the slot's next request, the fill ended with an error response
   * - ``tw_rd_valid``
     - ntt to key
     - 1
     - read one beat of a slot
   * - ``tw_rd_slot``, ``tw_rd_beat``
     - ntt to key
     - 1, 8
     - slot and beat
   * - ``tw_rd_data``
     - key to ntt
     - 512
     - corrected beat, two cycles after ``tw_rd_valid``
   * - ``tw_rd_res``
     - key to ntt
     - 16 x 7
     - with the data, the residue modulo 127 of each word, formed from the decoder output
   * - ``tw_rd_uncorr``
     - key to ntt
     - 1
     - with the data, the beat had an uncorrectable word, so the slot is invalidated and the operation
       reports ``ST_TWIDDLE``
   * - ``tw_release_valid``, ``tw_release_slot``
     - ntt to key
     - 1, 1
     - pulse, the operation that was answered with this slot no longer reads it
   * - ``tw_release_ctx``
     - ntt to key
     - ``CTX_W``
     - with ``tw_release_valid``, the context of that operation

Both masters also report every burst answered with SLVERR or DECERR to the reliability unit, dead
bursts of killed operations included. A read burst is reported once at its last beat, whatever
number of its beats carried the error, and a write burst at its write response.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - meaning
   * - ``bus_err`` of the data DMA
     - dma to rel
     - 2
     - pulse per bit: [0] a data read burst, [1] a data write burst, answered with an error; ring
       bursts are not reported here. Counted on ``LMF_SRC_DMA``
   * - ``bus_err`` of the streamer
     - key to rel
     - 1
     - pulse, a key burst answered with an error. Counted on ``LMF_SRC_KEY``
   * - ``twid_bus_err``
     - key to rel
     - 1
     - pulse, a twiddle table burst answered with an error. Counted on ``LMF_SRC_KEY``

Inside the data DMA and the streamer, the shared operation table (``lmf_dma_ops``) holds four
operations and the ID table (``lmf_dma_ids``) one entry per AXI ID. A killed operation's entry is
freed once it has completed, while its bursts still drain. Those bursts are marked dead in the ID
table in the cycle after the kill, and from then on only the ID table tracks them. Their data is
discarded and their ends and errors never reach the operation table.

Ring traffic (``lmf_ctx_top`` and ``lmf_dma_top``). Descriptor fetches, parameter block fetches and
completion records use ring IDs of their context and kind (AXI IDs ``RING_ID_BASE`` and up) and
never a data ID.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``ring_req_valid``, ``ring_req_ready``
     - ctx to dma, dma to ctx
     - 1
     - request
   * - ``ring_req_write``
     - ctx to dma
     - 1
     - write one beat (a completion record), else read
   * - ``ring_req_ctx``
     - ctx to dma
     - ``CTX_W``
     - owning context
   * - ``ring_req_kind``
     - ctx to dma
     - 2
     - 0 descriptors, 1 parameter block, 2 completion record
   * - ``ring_req_addr``
     - ctx to dma
     - ``ADDR_W``
     - 64-byte aligned host address
   * - ``ring_req_beats``
     - ctx to dma
     - 5
     - 1 to 16 beats, within one 4 KB page
   * - ``ring_req_wdata``
     - ctx to dma
     - 512
     - the record to write
   * - ``ring_rsp_valid``
     - dma to ctx
     - 1
     - pulse, one beat of read data or one write response
   * - ``ring_rsp_ctx``, ``ring_rsp_kind``
     - dma to ctx
     - ``CTX_W``, 2
     - owner and kind of the request
   * - ``ring_rsp_data``
     - dma to ctx
     - 512
     - read data beat
   * - ``ring_rsp_last``
     - dma to ctx
     - 1
     - last beat of the request, or the write response
   * - ``ring_rsp_err``
     - dma to ctx
     - 1
     - the beat or write response carried SLVERR or DECERR

The context and kind of a request name its AXI ID, so the context manager keeps at most one request
of each kind outstanding per context, from ``ring_req_valid`` to its last response pulse. After a
kill the context makes no new request until its fault record has been answered.

Control path
------------

Register bus (``lmf_host_top`` to every unit with registers). The host interface decodes AXI4-Lite and
drives one register access per cycle. Each unit decodes its own address range, applies a write in the
cycle of ``reg_wr_valid`` and returns read data one cycle after ``reg_rd_valid``, driving zero when the
address is not its own. The host interface ORs the read data of all units.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``reg_wr_valid``
     - host to units
     - 1
     - write strobe
   * - ``reg_rd_valid``
     - host to units
     - 1
     - read strobe
   * - ``reg_addr``
     - host to units
     - ``AXIL_ADDR_W``
     - byte address, 4-byte aligned
   * - ``reg_wdata``
     - host to units
     - 32
     - write data
   * - ``reg_rdata``
     - each unit to host
     - 32
     - read data, one cycle after ``reg_rd_valid``

Descriptors and parameters (``lmf_ctx_top`` to ``lmf_cmd_top``)

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``desc_valid``, ``desc_ready``
     - ctx to cmd, cmd to ctx
     - 1
     - the head descriptor of a running job's context
   * - ``desc_ctx``
     - ctx to cmd
     - ``CTX_W``
     - its context
   * - ``desc_data``
     - ctx to cmd
     - ``DESC_W``
     - the 64-byte descriptor
   * - ``cmd_ctx_idle``
     - cmd to ctx
     - ``CTXS``
     - bit c is high while context c's sequencer holds no command. The context manager registers it
       on entry and keeps a context from dispatching for two cycles after its command leaves.
   * - ``prm_wr_valid``
     - ctx to cmd
     - 1
     - pulse, write one beat of a parameter block into the context's slot
   * - ``prm_wr_ctx``, ``prm_wr_beat``
     - ctx to cmd
     - ``CTX_W``, 5
     - context and beat number
   * - ``prm_wr_data``
     - ctx to cmd
     - 512
     - the beat
   * - ``cmd_fault_valid``, ``cmd_fault_ctx``, ``cmd_fault_code``
     - cmd to rel
     - 1, ``CTX_W``, ``FAULT_W``
     - pulse, a bad descriptor or an address outside the context's window

Job control

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``adm_req_valid``, ``adm_req_ready``
     - ctx to mmu, mmu to ctx
     - 1
     - the admission queue head asks for its peak; ``ready`` means it was reserved, or, for a
       context being killed, that nothing was reserved and the request is over
   * - ``adm_req_ctx``, ``adm_req_pages``
     - ctx to mmu
     - ``CTX_W``, 12
     - context and declared peak
   * - ``jend_valid``, ``jend_ctx``
     - sb to ctx
     - 1, ``CTX_W``
     - pulse, a JOB_END retired: every older operation of the context has retired
   * - ``jrel_valid``, ``jrel_ready``
     - ctx to mmu, mmu to ctx
     - 1
     - unmap every handle of the context and return its reservation
   * - ``jrel_ctx``
     - ctx to mmu
     - ``CTX_W``
     - the context
   * - ``jrel_done``
     - mmu to ctx
     - 1
     - pulse, the context owns no page and no reservation, and every retire of it has been applied
   * - ``job_active``
     - ctx to rel
     - ``CTXS``
     - level per context, a job is admitted and has not completed (watchdog runs)
   * - ``wdog_budget``
     - ctx to rel
     - ``CTXS`` x 32
     - the contexts' watchdog budgets in cycles
   * - ``ctx_window``
     - ctx to cmd
     - ``CTXS`` x 4 x ``ADDR_W``
     - per context: read window base and limit, write window base and limit

Context kill (``lmf_rel_top`` to every unit). A kill is requested by a fault or a host abort and
sequenced by the reliability unit. It holds ``kill_valid`` and ``kill_ctx`` until every unit acknowledges.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``kill_valid``
     - rel to units
     - 1
     - level, context ``kill_ctx`` is being killed
   * - ``kill_ctx``
     - rel to units
     - ``CTX_W``
     - the context
   * - ``kill_ack``
     - each unit to rel
     - 1
     - level, the unit holds no work of ``kill_ctx``: queued work dropped, the running operation
       stopped at its next row and completed as ``ST_ABORTED``; the DMA and the streamer do not wait
       for the context's bursts on the bus, which drain afterwards with their data discarded
   * - ``kill_done``
     - rel to ctx
     - 1
     - pulse, every unit acknowledged and the memory manager released every page of the context
   * - ``fault_wait``
     - rel to ctx
     - ``CTXS``
     - level per context, its fault is queued or its kill is running; the context takes no
       descriptor, and a JOB_END that retires gives no OK record
   * - ``ctx_bursts``
     - dma and key to ctx
     - ``CTXS``
     - level per context, an operation of the context not yet completed (operation table) or a
       burst of it still on the bus (ID table); the two units' vectors are ORed at the top

``kill_valid`` is low two cycles after the first cycle in which every ``kill_ack`` is high, and
``kill_done`` is asserted in the first cycle in which it is low. Kills are started one at a time in the order the
faults arrived, so a faulted context waits behind at most 15 other kills, none of which waits for
memory. The context manager writes the fault record after ``kill_done``, once the context's bit of
``ctx_bursts`` is low and no ring request of the context waits at the ring port.

No unit's acknowledge may wait for another context's progress or bursts. The context manager, the
expander and the scoreboard acknowledge on these conditions:

.. list-table::
   :header-rows: 1

   * - unit
     - ``kill_ack`` high when
     - not waited for
   * - ``lmf_ctx_top``
     - the context is dead, or is writing the record of an earlier job, no release or admission
       request of it is open with the memory manager, and no descriptor or parameter fetch of it is
       waiting to enter the ring port (both are dropped at the kill). The acknowledge is registered
     - a ring request of the context already at the ring port, which is served unchanged, and the
       earlier job's record
   * - ``lmf_cmd_top``
     - the context's sequencer is idle, none of its operations is between pick and output buffer, and
       none of its micro-operations is offered on the dispatch port
     - a micro-operation of the context behind another context's in the output buffer, which is
       dropped unoffered
   * - ``lmf_sb_top``
     - the context holds no window entry, its last retire pulse has been sent and no fault report of
       it is waiting
     - a free window slot. A dispatch of the context is taken and dropped from the cycle after the
       kill starts

The memory manager sweeps a killed context one handle per step of its control pipeline's release
lane. Only the handles that a destination bind other than a FREE has written since the context's
last sweep are visited, at most 256. A job release sweep that is already running finishes first, so
a kill waits behind at most one other sweep. Retire steps of other contexts go ahead of a sweep step,
so that a kill does not slow the retires of the contexts that keep running. A sweep step also waits
while more than two versions queue for release, because a full release queue would stop the retires
of every context. Both waits are bounded. Once one retire step of other contexts (in a kill) or
four (in a job release) have been taken past a waiting sweep step, the sweep step is taken in the
first cycle in which the release lane has room for a retire step. Bind steps of other contexts go on beside the sweep in the bind lane. The
sweep ends in the cycle of its last step, or in its first cycle when it finds no marked handle. The
memory manager asserts ``kill_ack`` two cycles after the sweep ends, or one cycle after the context
becomes clean (no version, page, charge or reservation left, and every retire of the context
applied, so no slot record of it is open) if that is later.

Faults (each unit to ``lmf_rel_top``). A unit that finds a context fault outside a micro-operation's
completion (bad descriptor, ring bus error, scrubber, streamer fill error) reports it here. Faults that
end a micro-operation arrive through its completion and are reported by the scoreboard.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``flt_valid``
     - unit to rel
     - 1
     - pulse, a context fault
   * - ``flt_ctx``
     - unit to rel
     - ``CTX_W``
     - the context
   * - ``flt_code``
     - unit to rel
     - ``FAULT_W``
     - ``FAULT_*``
   * - ``flt_info``
     - unit to rel
     - 32
     - detail for the error log (address bits, page or slot)

Indirect monomial port behaviour
--------------------------------

``MONO_INDIRECT`` and ``MONO_SUB_INDIRECT`` (see the indirect monomial multiplication section of the
interface specification) use the permutation unit's ports as they are. No new port or field is needed,
because the exponent's location travels in ``SRC1`` and ``IMM``. The scoreboard treats ``SRC1`` as one
source handle for hazards and binding, and the memory manager checks its degree and prime index
against the operation as for any source.

For an operation of degree N at ``LANES`` lanes, with w = ``IMM mod N``, the unit does the following
before the first row of ``SRC0``:

1. It requests a translation with ``xlt_req_opnd`` = ``OPND_SRC1``, ``xlt_req_limb`` = 0 and
   ``xlt_req_block`` = ``(w / LANES) / 32``, the page-list block that holds row ``w / LANES``.
2. It reads that row on its read port, at page entry ``(w / LANES) / 4 mod 8`` of the block and bank
   ``(w / LANES) mod 4``.
3. It takes lane ``w mod LANES`` of the returned row and keeps bits [log2 N : 0] as the exponent e.
4. It runs the rows of ``SRC0`` exactly as ``MONO`` (``MONO_INDIRECT``) or ``MONO_SUB``
   (``MONO_SUB_INDIRECT``) with ``IMM`` = e.

No other translation or read of the operation is outstanding during steps 1 to 3. The outcomes of the
exponent read are these:

.. list-table::
   :header-rows: 1

   * - exponent word
     - rows of ``SRC0``
     - completion
   * - clean
     - run with e
     - by the rows
   * - poison bit set
     - run with e, every word written has its poison bit set
     - ``ST_UNCORR``
   * - residue differs from the word
     - not run, nothing written
     - ``ST_RESIDUE``
   * - ``xlt_rsp_err`` on the exponent's translation
     - not run, nothing written
     - ``ST_UNCORR``
   * - kill of the context before the word is in
     - not run, nothing written
     - ``ST_ABORTED``

The exponent costs one translation and one row read per operation, not per limb. A reissue after
``ST_RESIDUE`` reads the exponent again.

Broadcast multiply-accumulate port behaviour
--------------------------------------------

``MAC_BROADCAST`` (see the broadcast multiply-accumulate section of the interface specification) is
issued to the modular arithmetic unit on its existing port, and uses the unit's ports as they are.

With w = ``IMM mod N``, the unit translates ``OPND_SRC0`` limb 0, block ``(w / LANES) / 32``, reads
row ``w / LANES`` on ``SPM_P_MAU_RD1`` and keeps lane ``w mod LANES`` with its residue and poison bit.
The rows of ``SRC1`` are translated with ``OPND_SRC1`` and read on ``SPM_P_MAU_RD0``, and those of
``SRC2`` on ``SPM_P_MAU_RD2`` as for ``MAC``. Rows of ``SRC1`` and ``SRC2`` can be read before w is
in, but none enters the lanes until it is. w enters the lanes where ``SMUL`` takes ``CNST``, with its
carried residue, so the multiplier's operand check covers it like any scratchpad word.

.. list-table::
   :header-rows: 1

   * - word w
     - completion
   * - clean
     - by the rows
   * - poison bit set
     - every word written has its poison bit set, ``ST_UNCORR``
   * - residue differs from the word
     - ``ST_RESIDUE``, the rows still run
   * - ``xlt_rsp_err`` on the translation of w
     - ``ST_UNCORR``, the rows stop as for any translation error

This costs one translation and one row read per operation, and a reissue reads w again. The read of w
shares ``SPM_P_MAU_RD1`` with the ``SRC1`` stream of the other operation slot, so it can delay one of
that stream's rows by a cycle.
