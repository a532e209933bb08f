Design review
=============
The architecture plan was reviewed before design work by reviewers who had no part in it and who got only
the requirements and the plan. Each finding below is a concrete failing case worked through the plan. The
table keeps the case, its severity, the fix now in the design (or the reason for none) and the test or run
that covers it. A later reading of the plan and the requirements added the rows marked R2. The rows
marked R3 came from a reading of the landed block and from its top-level tests and fault campaign, not
from an independent review. The rows marked R4 came from an independent review of the kill that no
longer waits for bursts and of the binding port that takes one micro-operation per cycle, given the
requirements and the documents only. The rows marked R5 came from an independent review of three plans,
given the requirements, the documents and the plans only: the memory manager's two lanes, kill
acknowledges that wait for no other context, and the DMA tables and error counts under a kill. The rows marked R6 came
from traces of the block's own tests and from an independent review of the changes they led to,
given the requirements and the documents only. The rows marked R7 came from a reading of the
documents against the landed block. Where
the covering test has not landed or fails, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - row
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - y = NTT(x) holds x. A younger x = a*b commits. The NTT fails its residue check late and retires,
       dropping its reference, so the old pages of x go to another context before the reissue reads them.
     - high
     - A first residue failure is not a retire. The entry keeps its slot, hazard position and every
       binding and is reissued in place.
     - Scoreboard directed tests of an in-place NTT with a younger writer of its source in flight and of
       an in-place multiply-accumulate (``dv/unit/sb_directed``), and the protocol models (``make
       model``). At the top, ``top_retry_inplace`` forces the failure on both and ``top_retry_second``
       forces a second one.
   * - 2
     - Job 1 leaves twiddle table T (prime q1) tagged in a buffer. The host rewrites T for q2. Job 2 hits
       the tag and transforms with q1 twiddles while every residue check passes.
     - high
     - Dedicated twiddle slots tagged by address, length, prime and degree, valid only after a clean
       complete fill and only while a job that fetched them is live, plus a host invalidate register.
     - Streamer tag test with a table rewritten at the same address for a new prime (``dv/unit/key``).
       The top-level back-to-back job test is ``top_twiddle_rewrite``.
   * - 3
     - Context A is killed while its table fill is in flight. The discarded fill leaves the tag valid and
       context B's NTT uses stale words or waits forever.
     - high
     - A fill belongs to its slot. A kill removes only the context's requests and bindings. An error
       response invalidates the fill and faults every bound context.
     - Streamer tests of a kill during a shared fill, with and without another bound context, and of an
       error response on a shared fill (``dv/unit/key``). At the top, ``top_contain_shared_fill``
       passes.
   * - 4
     - Reset while a load and a half-sent store are outstanding. After reset a descriptor fetch reuses ID 0
       and receives the old read data, and the completion record supplies the old store's missing beats.
     - high
     - ``rst_n`` is also the reset of the three AXI links. Halt bits and an idle status give a stop
       without reset.
     - Unit tests of reset in mid-traffic with an access in the first cycle after it (``dv/unit/host``,
       ``dv/unit/dma``, ``dv/unit/key``). The top-level test is ``top_reset``.
   * - 5
     - A faults with poison in its pages. B's LOAD takes one of them and the scrubber reads the row before
       B's burst lands, faulting B.
     - medium
     - The owner table keeps a committed bit. Only pages of committed versions are charged.
     - Reliability unit test of scrubber errors on committed and uncommitted pages (``dv/unit/rel``).
       At the top, ``top_contain_poison_refill`` runs the patrol scrubber over the refilled page.
   * - 6
     - An upset in the quotient multiply of the reduction satisfies the residue identity, so a wrong
       product passes.
     - high
     - Every multiplier also checks that the discarded low half is zero and that the result is below q.
     - Multiplier lane fault campaign (``dv/unit/modmul``).
   * - 7
     - A bit flips in a delay line, the permutation network or the NTT output assembly after the last
       arithmetic check, and the encoder writes valid check bits over the wrong word.
     - high
     - Every word carries its residue from the SECDED decoder to the SECDED encoder, and the write port
       rechecks it.
     - Scratchpad write-port check test (``dv/unit/spm``). Top-level upset campaign
       (``top_upset_campaign_1`` to ``top_upset_campaign_4``): of 178 upsets on the MAU result delay
       line, the permutation network and rotator and the NTT output assembly, 175 were caught and
       retried, including every upset of the poison bit in the delay line, which the write port now
       fails on a matching residue. The other three flipped tag bits of the network that the stream
       never reads.
   * - 8
     - Context 0 holds 1,900 pages and faults while 15 contexts release pages. A one-page-per-cycle free
       list takes about 7,500 cycles.
     - medium
     - Eight interleaved free FIFOs release a page-list block of 8 pages per cycle.
     - Memory manager release test, 1,984 pages freed in 368 cycles while other contexts allocate
       (``dv/unit/mmu_release``). At the top, ``top_contain_release`` measures 277 cycles from an
       abort of a context holding 1,904 pages to the admission of a job that needs them.
   * - 9
     - The first NTT after a prime change waits 512 cycles for its table, and a pipeline drain per pass
       pushes the 65,536-point NTT past 4,800 cycles.
     - medium
     - Passes run back to back, twiddle slots are dedicated, and the NTT unit takes one queued operation
       so tables are fetched a transform early. The budget includes one cold fetch.
     - NTT target test with a cold and a prefetched table (``dv/unit/ntt_target``).
   * - 10
     - Descriptor fetches take data burst slots, so limb loads drop to about 91 % and stop overlapping the
       NTT.
     - low
     - 6-bit IDs. Ring traffic has up to 4 slots of its own.
     - DMA load-rate test with ring traffic running, 4,096 beats in 4,829 cycles
       (``dv/unit/dma_rate``).
   * - 11
     - y = NTT(x) waits for a busy NTT unit. FREE x has no hazard and releases the pages of x, which
       another context then loads.
     - high
     - FREE is a writer of its handle. Sources are bound at dispatch, so a waiting reader already holds a
       reference to the version that FREE unmaps.
     - Scoreboard directed tests of FREE behind a stalled reader and behind an in-flight writer
       (``dv/unit/sb_directed``) and the memory manager's FREE-behind-reader check (``dv/unit/mmu``).
       The top-level test is ``top_free_hazard``.
   * - 12
     - Context A's second JOB_BEGIN waits behind A's running job at the head of the admission queue and
       blocks every other context.
     - medium
     - A JOB_BEGIN joins the arrival order only after its own context's previous job completed.
     - Context manager admission test (``dv/unit/ctx``). At the top, ``top_followup_admit``.
   * - 13
     - One fixed radix-4 forward wiring cannot transform odd log N or run the inverse from bit-reversed
       evaluation form.
     - medium
     - Four wirings chosen per pass and a stated pass schedule for every N.
     - NTT unit tests over every degree, forward and inverse (``dv/unit/ntt``).
   * - R2-1
     - Context 3 queues a STORE whose legal-looking host address points into context 7's output buffer.
       No descriptor check fires and the DMA overwrites context 7's finished result. A wrong LOAD address
       reads another tenant's data the same way.
     - high
     - Each context has a read window and a write window programmed only by the host. The expander checks
       the whole range of every descriptor-supplied address before any burst, and a violation faults the
       context.
     - Expander window tests for LOAD, STORE, KEY_LOAD and a twiddle table (``dv/unit/cmd``). The
       top-level test is ``top_addr_window``.
   * - R2-2
     - An operand register of a multiplier flips after its residue was formed, and the other operand is a
       multiple of 127. The predicted and actual residues are both zero, so the wrong product passes.
     - high
     - Each multiplier rechecks both operands against their carried residues in the cycle that consumes
       them.
     - Multiplier lane fault campaign, operand case (``dv/unit/modmul``).
   * - R2-3
     - Context 3 is aborted with 32 STORE bursts outstanding. The fault record reaches the host before the
       write responses. The host hands the buffer to another tenant and the old writes land in it.
     - high
     - The fault completion record, its interrupt and fault clear wait until every burst of the context
       has drained, write responses included. Pages may be freed earlier.
     - Context manager held-record tests (``dv/unit/ctx``), and the DMA and streamer kill tests,
       whose burst status stays high until the last write response or held read (``dv/unit/dma``,
       ``dv/unit/key``). At the top, ``top_abort`` and the ``top_contain_*`` tests check that no
       burst of the context is open at its record.
   * - R2-4
     - An upset clears an adder's correction bit, leaving q + 5. The residue predicted from the same bit
       matches, so the non-canonical word is committed.
     - medium
     - Every adder, subtractor and butterfly output is compared with q by a comparator independent of the
       correction bit.
     - Adder correction-bit case (``dv/unit/modadd``).
   * - R2-5
     - A correctly declared job has a FREE waiting behind a STORE that another context's DMA traffic holds
       up. A younger NTT does not fit the reservation, nothing of the context is in flight, and the
       under-declared rule faults the job.
     - medium
     - The quota fault is raised only when the writer that does not fit is the oldest unretired entry of
       its context.
     - Protocol models (``make model``) and the scoreboard's quota counterexample tests
       (``dv/unit/sb_directed``). The refusal is final only when the memory manager has nothing of the
       context still in flight (``rsv_rsp_final``).
   * - R3-1
     - The first doorbell after reset finds ``INIT_DONE`` set, but admission waits about 4,000 cycles for
       the memory manager to clear its 4,096-entry handle table one entry per cycle and to fill its
       version free list.
     - medium
     - The handle table is one bank of 256 entries per context, and all banks clear together. Version
       numbers not yet used since reset come from a counter ahead of the free list.
     - ``top_first_read`` (first limb read within 300 cycles of the doorbell, after reset and after a
       reset in mid-traffic), in Verilator and Icarus.
   * - R3-2
     - Eight back-to-back products on resident limbs take 325 cycles each against 284. The write stream
       claims its bank after the two reads, starts each product late and loses its bank once per page.
     - medium
     - The write stream claims its bank ahead of the reads, which gives 274 cycles. The change shifted
       the memory model's random latencies in ``top_contain_watchdog``, whose job after the fault
       clear overran the victim's 800-cycle budget, as it did without the change at other seeds. That
       job now gets a budget of its own.
     - ``top_mul_rate`` (16-lane proxy of the 256-lane target) and the ``mau`` unit test, pass in
       Verilator. The 256-lane ``top_target_mul`` runs under ``make top-target``.
   * - R3-3
     - An upset sets the poison bit of a good word in the product's delay line. The write port skips its
       residue check for poisoned words, so the word is stored as poison and the context later faults
       with ``UNCORR`` instead of retrying.
     - high
     - The write port fails a poisoned word whose residue matches its data, because a word poisoned by
       the decoder carries a residue one off its data. A second poison copy in the arithmetic lane tells
       an upset of the lane's own poison bit apart.
     - Directed cases in ``dv/unit/spm`` and ``dv/unit/mau``, and ``top_upset_campaign_2``.
   * - R3-4
     - The reissue of a transform reads an uncorrectable twiddle word again. The NTT unit reports it as a
       residue failure, so both bound contexts fault with ``RESIDUE`` instead of ``TWIDDLE``.
     - low
     - A completion status of its own (``ST_TWIDDLE``), retried once like a residue failure.
     - ``top_contain_twiddle_uncorr_twice``, ``top_contain_twiddle_uncorr`` and the ``twiddle_codes``
       case of ``dv/unit/sb_directed``.
   * - R3-5
     - The sign and page tags of ``AUTO_COEF`` words cross the lane network and rotator with no check, so
       one upset negates a coefficient or writes it to another page.
     - medium
     - An even parity on the tags, formed in the staging step and checked where they enter the
       negating subtractor, fails the operation with ``ST_RESIDUE``. The failing lane is left out of
       the row's write enables, because its page index may name a page outside the destination.
     - Tag upsets (a page bit, the sign, the parity bit) in ``dv/unit/perm`` and ``dv/unit/perm_full``,
       where a page bit at 256 lanes names a page outside the destination. The bench counts the rows
       written with a dropped lane.
   * - R3-6
     - A faulted context holds 1,900 of 2,048 pages while the other fifteen contexts run. Their retire
       rate must not drop by more than 1 % across the release.
     - medium
     - The memory manager's sweep of the faulted context filled the release queue and closed the
       control pipeline to every context. The sweep now waits while more than two versions are
       queued. The others run in-place ``MUL`` and ``ADD`` chains of 32 pages that keep the MAU busy,
       because at 16 lanes only four jobs of the smallest limb fit beside the faulted context.
     - ``top_contain_release_busy`` passes (rate 3.4 % higher after the abort, longest retire gap
       during the kill 106 cycles against 110 before). Without the fix, on the memory manager of
       that time, a bind waited 29 cycles during the kill against 15 before.
   * - R3-7
     - ``KEYSWITCH``, ``CMULT`` and ``ROTATE`` took one prime per digit and one special prime, and left
       the division by P to software.
     - high
     - Digits of 1 to 3 primes with as many special primes, raised by base conversion over every prime
       of the digit, and ModDown (conversion from the special primes, subtraction, multiply by
       P^-1 mod q_i) in the microcode, so the commands end over Q.
     - ``top_keyswitch_d3a1_*``, ``top_keyswitch_d1a3_*``, ``top_keyswitch_d2a2_*`` (N = 2,048 and
       4,096), ``top_cmult_d2a2_2048``, ``top_rotate_d2a2_2048``, ``top_ckks_chain_2048``, and the
       model's check against a direct big-integer switch.
   * - R3-8
     - ``make synth`` stalled in Yosys on the whole hierarchy, and the datapath units had never been
       timed at full size.
     - medium
     - Bottom-up synthesis: each module repeated per lane once, then each unit at full size with
       those modules as black boxes carrying their timing models. The DMA's landing queue moved into
       macros. The arithmetic unit's lane and unit still miss the clock.
     - ``make synth``, unit by unit. The table in the synthesis note gives the units timed so far.
   * - R3-9
     - One more pipeline stage in the arithmetic lane moves the bank phase where the write stream
       settles. With the write claiming its bank first, every collision fell on a read and came back
       a lane latency later, so a 65,536-word product took 295 cycles against 284.
     - medium
     - The write claims last unless the result reservation is within two rows of full, and the
       result queue holds the lane latency plus 8 rows, so the write's slips stay in the queue.
     - ``mau_target`` and ``mau_target_deep`` (282 cycles each), ``top_mul_rate`` and
       ``top_mul_rate_deep``, ``mau``, and ``top_target_mul`` under ``make top-target`` (278.50).
   * - R3-10
     - An upset in a lane group's copy of the modulus gives 16 lanes a consistent wrong q, which their
       port residue accepts.
     - high
     - Each group checks its modulus copies against the residue carried with q, and its control
       copies against a parity bit.
     - ``mau`` (upsets of the copies under a live row).
   * - R3-11
     - A field that reaches all 256 lanes from one gate fails timing, and the copy registers that fix
       it are merged back into one by synthesis. Per-group copies of a bank arbiter can be put out of
       step by one upset, so 16 lanes follow another port.
     - medium
     - Copies in generate blocks marked ``keep``, which the flow keeps. One arbiter per bank, with
       each group's pointer copy reloaded at every grant.
     - ``make synth`` steps of ``lmf_scale_top`` (+508.2 ps) and ``lmf_spm_top`` (copies kept),
       ``spm`` and ``spm_macro``, and the top-level tests.
   * - R3-12
     - The glue of ``lmf_top`` with every unit pin as a port (436,000 bits) never finishes in OpenSTA.
     - medium
     - The glue is timed on the timing models that the unit steps write, and on a unit's netlist
       where it has no model.
     - ``make synth`` glue step (24 s, +235.5 ps on nine models, failing for the three missing).
   * - R3-13
     - A kill while other contexts keep more than two versions queued for release: the sweep of the
       faulted context waits with no bound, so the page release has none.
     - medium
     - A waiting sweep step goes after at most four bind or retire steps of other contexts.
     - ``make formal`` (``mmu_sweep_hold``, ``mmu_kill_ack``), ``top_contain_release_busy``.
   * - R3-14
     - After a reset from unknown state, ``desc_ready`` of the expander and ``disp_ready`` of the
       scoreboard stay unknown, because each indexes a per-context table with the context field of
       an empty queue head.
     - low
     - The field is looked up only with valid high.
     - ``make netlist-sim`` (reset from X in Icarus), ``cmd``, ``sb``.
   * - R3-15
     - Layout port delays taken from the clock port fail hold on every input by the clock-tree delay,
       and hold repair gives up.
     - medium
     - On the layout the port delays are taken from the clock at one of the unit's own flops.
     - ``make pnr`` on ``lmf_host_top``.
   * - R3-16
     - A key switch at level 3 with a key made for L = 4 and alpha = 2: the cut last digit makes the
       sequence read a handle and a prime that the level does not have.
     - high
     - Guarded entries (a bound from the header, a guard on ``PIDX`` or ``IMM``), the special primes
       first in the parameter block, and the weights of the whole digit modulus.
     - ``top_keyswitch_levels_2048``, ``top_ckks_levels_chain_2048``, the model's integer check.
   * - R3-17
     - A double error in a sequence line sets a guard bit, so an entry is dropped without a fault.
     - high
     - An entry whose line or descriptor words carry an uncorrectable error is never dropped.
     - ``cmd`` unit test.
   * - R3-18
     - A BFV multiply at L = 3 and N = 4,096 with every tensor component live needs more than 32 limbs
       and more than three loops.
     - medium
     - Each of the four products is scaled and freed on its own (peak 29 limbs), as a run of
       descriptors.
     - ``top_bfv_mul_l3_4096``, ``top_bfv_mul_depth2_4096``.
   * - R3-19
     - A BFV parameter set with B at most t N L^2 Q + L makes the correction of the scaled product
       wrap, and the product does not decrypt, with no fault.
     - medium
     - None in the block. The limit is in the specification, and the model refuses it.
     - Model self-test (refusal only). Listed in the known issues.
   * - R3-20
     - At 256 lanes the store landing queue is 41 single-port macros that never hold more than one row,
       with eight pointer copies that are not compared, so an upset in one copy returns a stale row for
       its lanes.
     - medium
     - The queue is one register row from 32 lanes up, and a row is asked for only when none is in
       flight or landed.
     - ``dma_rate`` (4,096-word store in 443 cycles against 444), ``dma``.
   * - R3-21
     - ``PACK`` sequence 24 with a sample count that is not a power of two, or a job whose gadget
       levels are not 3.
     - low
     - None. The specification requires both, and a wrong result stays in the context that asked.
     - Not tested. Listed in the known issues.
   * - R4-1
     - A MUL fails its bind on an unmapped second source after its first source and destination steps are
       taken, and an ADD that reads the destination binds in the next cycle. The documents do not
       say which steps are undone or who closes the slot, and an open slot would hold the context's
       kill acknowledge and, through it, every later kill.
     - high
     - None yet. The documents leave the undo of a partial bind open. Listed in the known issues.
     - ``dv/unit/mmu`` draws refused binds, and ``top_fault_codes`` reads a handle that was never loaded.
       No test puts a bind that reads the failed entry's destination right behind it.
   * - R4-2
     - Sixteen contexts aborted back to back. Kills run one at a time and each sweep takes 256 steps, so
       the last kill starts more than 4,000 cycles after its abort, and about 577 cycles per kill
       beside busy contexts puts the ninth of nine at about 5,200.
     - high
     - Partly fixed by R6-2. A sweep now visits only the handles its context has written, but kills
       still run one at a time, and contexts that have written all 256 handles still take 256 steps
       each. Listed in the known issues.
     - ``top_kill_four_held`` (four contexts), ``top_kill_nine_busy`` (nine contexts with few written
       handles beside six busy ones, pages back 408 cycles after the last abort).
   * - R4-3
     - A context is aborted while its next micro-operation waits for a window slot, and the window is full
       of other contexts' entries behind reads that memory holds for 16,000 cycles. The offered
       dispatch holds the scoreboard's kill acknowledge until a slot frees, so this kill and every
       kill behind it wait for another context's bursts.
     - high
     - The scoreboard takes and drops a dispatch of a context under kill, and the expander marks a
       killed context's micro-operation in its output buffer stale.
     - ``top_kill_full_window``, ``kill_full_window`` of ``dv/unit/sb_directed``, ``dv/unit/cmd``.
   * - R4-4
     - Faulted contexts waiting for their kill keep their window credit and their sequencers keep
       expanding, so four contexts faulting together can take most of the window while the live
       contexts wait.
     - medium
     - None yet. Listed in the known issues.
     - Not tested.
   * - R4-5
     - A killed context's DMA or streamer operation entry stays until its bursts drain, so four killed
       LOADs with reads held by memory fill the data DMA's table and stop every other context's LOAD
       and STORE. Held ring bursts of killed contexts can likewise hold all four ring slots.
     - high
     - A killed operation's entry is freed while its bursts drain, and the ID table marks those bursts
       dead. Ring bursts have IDs of their own context (R6-3).
     - ``top_kill_held_loads_live``, ``dv/unit/dma``, ``dv/unit/key``. Ring bursts as in R6-3.
   * - R4-6
     - FAULT_CLEAR written while the context still drains: the reliability unit releases the context at the
       write while the context manager ignores it, and a late error response of the dead job then
       starts a second kill and a second record.
     - medium
     - None yet. Listed in the known issues.
     - Not tested.
   * - R4-7
     - The watchdog counts until the job completes, which is after its record is written, so a job that met
       its budget but waits on a full completion ring can be faulted after its OK record, and a
       count that expires during a drain adds a second log entry.
     - medium
     - None yet. Listed in the known issues.
     - ``top_watchdog_during_drain`` covers the expiry while another context drains only.
   * - R4-8
     - An aborted admission head is answered only when its own kill starts, so contexts queued behind it
       wait for every kill ahead of it.
     - medium
     - None yet. Listed in the known issues.
     - ``top_abort_queue_head`` and ``_holder`` cover one kill ahead at most.
   * - R4-9
     - The memory manager's ``kill_ack`` condition in the unit boundaries note left out the retires of the
       context that are still queued.
     - medium
     - The note gives the condition in full.
     - ``mmu_kill_queued_retire``.
   * - R4-10
     - The binding rate in the interface specification gave one every 2 cycles for every one-limb stream,
       which holds only for a micro-operation with one bound limb and an unmapped destination.
     - low
     - The specification gives the rate from the bind, retire and drop steps.
     - ``dv/unit/mmu`` rate cases.
   * - R4-11
     - FAULT_COUNT[6] counts DMA completions with ``ST_BUSERR``, so an error response on a held read of a
       killed LOAD is not counted and two failed bursts of one LOAD count once, while twiddle fills
       are counted per burst.
     - low
     - The data DMA and the streamer pulse once per burst answered with an error, dead bursts included,
       and the reliability unit counts the pulses.
     - ``top_count_data_slverr``, ``top_count_key_slverr``, ``top_count_held_abort``,
       ``top_twiddle_slverr``.
   * - R4-12
     - No bound is given for the fault record of a context with nothing to drain, so a late record cannot
       fail a test written from the specification.
     - low
     - None yet. The tests hold it to 5,000 cycles.
     - ``top_abort_queue_head``, ``top_abort_queue_head_holder``.
   * - R4-13
     - Contexts 1 to 4 hold the data DMA's four operation entries with LOADs whose reads memory holds for
       8,000 cycles, and context 5's STORE waits in the scoreboard's DMA offer register. An abort of
       context 5 waits until the DMA takes the STORE, so this kill and every kill behind it wait for
       other contexts' bursts.
     - high
     - The scoreboard withdraws an offer of a context under kill that its unit does not take, and the
       issue port contract in the unit boundaries note allows it.
     - ``kill_offered_entry`` of ``dv/unit/sb_directed``.
   * - R5-1
     - The memory manager's two lanes keep an up count and a down count per version. A version number
       handed out for the first time after a reset reads a down word that was never written.
     - high
     - The down count is banked and cleared with the handle table after reset.
     - ``dv/unit/mmu`` tests, checker ``lmf_mmu_ref_chk`` replaying both lanes.
   * - R5-2
     - A sweep step of a context reads the latest word in the cycle in which the context's last bind
       step writes it, and the latest RAM and the deferred-drop queue get two writers in one cycle.
     - high
     - The sweep starts only after the context's last bind step has left the bind lane, sweep drops have
       a queue of their own, and each lane has its own forward register.
     - Checker assertion that a sweep step never meets a bind step of its own context. No directed case.
   * - R5-3
     - A completion record write of an earlier job is in flight when its context is killed. Freeing its
       ring slot at the kill would lose the write response or the record.
     - high
     - Ring IDs are not freed at a kill, and the context manager still writes a queued record.
     - Not tested.
   * - R5-4
     - A killed context's entry in a scoreboard offer register waits for a unit that is busy with other
       contexts' held bursts. The same case as R4-13.
     - high
     - See R4-13.
     - ``kill_offered_entry`` of ``dv/unit/sb_directed``.
   * - R5-5
     - A bind fails after some of its steps are taken, and the two-lane plan gave no undo path for the
       references already taken. The same case as R4-1.
     - high
     - None beyond R4-1. Listed in the known issues.
     - As R4-1.
   * - R5-6
     - An operation stopped by an error response keeps its table entry until its held bursts return, so
       four such operations stop the other contexts' transfers.
     - medium
     - None yet. Listed in the known issues.
     - Not tested.
   * - R5-7
     - Kills still run one at a time, and deferred drops go ahead of the sweep, so seven contexts faulting
       together beside contexts that FREE mapped handles could pass 5,000 cycles (arithmetic).
     - high
     - None yet. Listed in the known issues with R4-2.
     - ``top_kill_mixed_causes`` (five faults, 76 cycles from the last abort to the last admission).
   * - R5-8
     - The fault record of a context with no bursts needs a ring slot, and live contexts' held reads can
       hold all four ring slots.
     - medium
     - See R6-3.
     - See R6-3.
   * - R5-9
     - A ring slot whose ID still carries a dead read is given to a new request while clean slots are free.
     - medium
     - No ring ID is shared between contexts since R6-3, so no free ID is picked.
     - See R6-3.
   * - R5-10
     - A twiddle slot in DROP waits for its dead fill, and the streamer holds one table request at a time.
     - medium
     - See R6-4.
     - As R6-4.
   * - R5-11
     - Dead store bursts sent with zero strobes would break the interface specification, which has all
       strobes set.
     - medium
     - Dead store beats go out with their buffered data and full strobes, which leaves every host word
       with its old contents or the job's right result.
     - Not tested directly. ``top_contain_data_write`` covers a store of a faulted context.
   * - R5-12
     - Error counting per burst: a chunk split at 4 KB is two bursts on one ID, a read's and a write's
       error can end in one cycle, and twiddle bursts could be counted twice.
     - low
     - The error flag is kept per burst, the data DMA pulses reads and writes on two bits, and the
       streamer pulses key bursts only, beside ``twid_bus_err``.
     - ``top_count_data_slverr``, ``top_count_key_slverr``, ``dv/unit/dma``.
   * - R6-1
     - A context runs a chain of dependent ADDs while another is killed. The sweep and the retire steps
       take turns in the release lane, so each retire of the chain ends two cycles later, its page comes
       back later and the next ADD gets its pages one reservation retry (4 cycles) later. Every ADD
       that retires during a sweep takes 122 cycles instead of 118.
     - medium
     - Retire steps go ahead of sweep steps. A waiting sweep step still goes once four retire steps
       have passed it in a job release, or one in a kill (see R6-6), so beside a steady stream of
       retire steps a job release sweep takes one step in five cycles and a kill sweep one in two.
     - ``top_kill_four_held``, ``top_kill_mixed_causes``, the ``mmu_sweep_hold`` proof.
   * - R6-2
     - Nine contexts faulted together beside busy contexts. Each kill sweeps all 256 handles of its
       context, one release-lane step each in turns with retire steps. At about 577 cycles per kill,
       the ninth gets its pages back after about 5,200 cycles. Every job release also spends 256
       release-lane steps beside other contexts' retires.
     - high
     - The sweep visits only handles that a destination bind other than a FREE has written since the
       context's last sweep. One mark per handle of every context is kept in flops that reset
       synchronously, set as the control pipeline takes the bind step and cleared when the sweep
       picks the handle. A sweep of n marked handles takes n steps.
     - ``mmu_kill_ack`` proof (every written handle swept before ``kill_ack`` and ``jrel_done``, no
       handle stepped twice), ``lmf_mmu_sweep_chk`` in the ``mmu`` unit tests,
       ``top_contain_release_busy`` (119 written handles, 344 cycles to ``kill_done`` against 661
       with the full sweep) and ``top_kill_four_held`` (106 cycles from the last abort against 839).
       No test faults nine contexts together.
   * - R6-3
     - Ring reads held by memory, of killed or of live contexts, keep the four ring slots of the data
       DMA. Four of them stop every other context's descriptor fetches and fault records, so a fault
       record waits for other contexts' bursts.
     - high
     - Ring bursts go on IDs of their context and kind: descriptor fetches on read ID 32 + c, parameter
       fetches on read ID 48 + c and records on write ID 32 + c. A context has at most one request
       of each kind outstanding, and a killed one starts none until its fault record, which waits for
       its own bursts, so an ID never carries two bursts. Nothing is freed at a kill, so a record in
       flight still returns its response (R5-3).
     - ``dv/unit/dma`` (one ring read of each of four contexts held 4,000 cycles while two more
       finish 48 ring requests in 1,000 cycles), checkers for one burst per ring ID in
       ``lmf_dma_top_chk`` and ``lmf_top_chk``. ``top_kill_ring_held`` (four contexts' ring reads
       held 16,000 cycles: a fifth context's fault record 1,323 cycles after its abort, a live
       context's job 12,244 cycles against 12,242 alone).
   * - R6-4
     - Two killed contexts hold both twiddle slots with abandoned fills whose reads memory holds. The
       streamer's one held table request waits for them to drain, so every live context's transform
       waits, and a third context's killed NTT operation queued behind that request holds its kill
       acknowledge, for as long as memory holds the reads.
     - high
     - An abandoned fill frees its slot at once, and the ID table marks its bursts dead, so their beats
       are dropped by ID and their error responses are still counted. A slot with a table always
       holds a binding, so a request waits only for releases. A slot still takes a new fill only once
       its last binding is released.
     - Case with two fills held 4,000 cycles in ``dv/unit/key``.
       ``dma_ids`` proof with dropped fills. The twiddle slot model is updated but not run.
   * - R6-5
     - Eight contexts each run passes of one ADD, one FREE of a mapped handle, one MONO, 31 FREEs of
       unmapped handles and 94 NOPs at 16 lanes. The retire stepper takes a cycle for every retire,
       so the release side needs 133 cycles for the 128 retires of each context's pass while the bind
       port needs 131. The retire queue holds 11 entries on average, slots close late, the bind
       stepper waits for them, and one context dispatches one micro-operation every 8.33 cycles.
     - medium
     - A retire with no limb closes its slot record at the edge that takes the pulse and never enters
       the retire queue. The bind port then sets the pace at 131 cycles per pass, 8.19 cycles per
       micro-operation of one context, which still misses the 8 cycles of ``top_dispatch_mix_16``.
     - ``top_dispatch_mix_16`` (known failing, 3,144 cycles for 384), the ``mmu`` unit tests and the
       control pipeline model, in which a FENCE retire closes its slot at once.
   * - R6-6
     - Eight live contexts FREE unmapped handles at one micro-operation per context every 8 cycles, so a
       retire step enters the release lane every cycle, and four contexts that have each written all
       256 handles are aborted back to back. With retire steps first and a sweep step let through only
       after four of them, each kill takes about 1,280 cycles and the fourth gets its pages back after
       about 5,120.
     - high
     - A kill sweep step goes after one retire step has passed it, so a kill takes about two cycles per
       written handle beside such a stream. A job release sweep still lets four pass. More than about
       nine contexts that have each written every handle, faulted together beside such a stream, would
       still pass 5,000 cycles (arithmetic). Listed in the known issues.
     - ``mmu_sweep_hold`` proof and ``lmf_mmu_ctl_chk`` for the hold of one. No top-level test puts
       kills beside a stream that fills the release lane.
   * - R6-7
     - Two killed contexts' 192-beat table fills are held by memory and hold 24 key master IDs. Their
       slots free at once, a third context's fill takes the last 8 IDs and that context is aborted too,
       so every ID carries a dead burst and live key loads and fills wait for memory.
     - medium
     - The interface specification (Faults and abort) states that a faulted context's bursts on the
       bus keep their AXI IDs and their places among their master's 32 until memory answers them.
       Listed in the known issues.
     - Not tested.
   * - R6-8
     - A context's OK record waits for room in a full completion ring when the context is aborted. The
       documents say that a killed context starts no new record until its fault record is answered,
       which read literally puts the waiting OK record after the fault record or nowhere.
     - medium
     - No design change. The interface specification's table of requests that meet gives the order: a
       job whose JOB_END retires before the abort reaches the context completes with an OK record,
       then the abort gives a fault record. The context manager's state machine keeps a record that is
       due through a kill (read in the RTL, not run), and the architecture's ring paragraph says
       that the due OK record is written first.
     - No test of the suite. Listed in the known issues.
   * - R6-9
     - The interface specification gave a job release's record timing, worked from the RTL and true only
       with no other context's retires in the release lane.
     - low
     - The specification gives the time on an idle block, 24 + B to 26 + B cycles, B counting one
       cycle or one per eight pages for each handle written other than by FREE, and says that other
       contexts' retires stretch the sweep to one handle in five cycles.
     - No test of the suite. Traces outside the suite at 16 lanes (N = 1,024, 2,048 and 4,096) and
       64 lanes (N = 1,024). Listed in the known issues.
   * - R7-1
     - The expansion section said that 8 busy contexts can fill every cycle, while its binding rates
       give one limb step per cycle, so 8 contexts with a stream of micro-operations on limbs
       dispatch slower than one micro-operation per context every 8 cycles.
     - low
     - The sentence holds for micro-operations that bind and release in one step each (NOP, FENCE,
       JOB_END, FREE of an unmapped handle), and streams with limbs go at the binding rates. No
       requirement sets a dispatch rate.
     - ``top_dispatch_rate`` (NOPs and FREEs of unmapped handles, 8.00 cycles). ``top_dispatch_mix_16``
       and ``top_dispatch_mix`` still hold their mixes to 8 cycles and fail.
