Scratchpad ordering and replay models
=====================================

The scoreboard and the memory manager share one protocol. Every micro-operation
is bound at dispatch, in program order, through one bind port. A source takes
the latest version of its handle, which the youngest older writer of the handle
wrote, whether that writer has committed or not. Each destination gets a new
version in fresh pages, and FREE binds its destination to no version. A version
stays allocated until its last reference drops. A micro-operation that fails its
residue check is replayed on the versions it was bound to, and a killed context
gives back every page.

We check this protocol in three Murphi models. All are sized so that two
contexts meet on a unit, on the window, on the page pool and on the free list.
Idle fields are left undefined, so retired entries, released versions and free
pages each collapse into one state. The message model covers the exchange
between the units, the scoreboard and the memory manager, with messages taken
in any order the design allows. The pipeline model covers the table pipeline
that both share, cycle by cycle, as specified below. The control pipeline model
covers the steps and stages in which ``lmf_mmu_ctl`` carries it out, with the
memory manager's own test of an empty context. A fourth model covers the
twiddle slots of the key and twiddle streamer, which every context shares.

Versions and references
-----------------------

The handle table holds two words per handle. The latest word names the version
that the last bind wrote, and the committed word names the version that the
last applied commit wrote. A version counts one reference for each of these:

- the latest word of its handle;
- the committed word of its handle;
- the binding of its writer, until the writer's retire has been applied;
- the binding of each reader, until that reader's retire has been applied.

A writer's new version therefore starts with a count of 2, and the old latest
version loses one. A commit turns the writer's binding into the committed
reference and drops the old committed version. A discard drops the writer's
binding. FREE clears the latest word when it is bound and the committed word
when its commit is applied. Because a reader holds its reference from dispatch,
a younger writer or FREE can never take its version away, and no write after
read wait is needed.

Message model
-------------

``dv/murphi/sb_mmu_messages.m`` holds the expander, the scoreboard window, the
memory manager, two units and the reliability unit's kill. The data DMA runs
LOAD and STORE. The arithmetic unit runs MUL (``d = f(s)``) and the in-place
NTT, which needs one scratch page. The expander draws every job one
micro-operation at a time from LOAD, STORE, MUL, NTT, FREE, FENCE and JOB_END,
reading only handles that are mapped in program order. Each job declares a peak
of 1 to 3 pages when it begins.

Binds go through one port and each is applied before the next dispatch, so the
model dispatches and binds in one step. Retires wait in a queue and are applied
in the order they were sent. Every other request to the memory manager is taken
in any order. A message that the receiving side does not expect in its current
state stops the run with an error.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Message
     - From, to
     - Content
   * - bind
     - scoreboard to memory manager
     - at dispatch, sources take the latest version, a writer gets a new
       version and FREE unmaps the latest word
   * - reserve
     - scoreboard to memory manager
     - charge for the oldest uncharged writer of a context, or a refusal
   * - issue
     - scoreboard to unit
     - a bound entry whose waits have cleared
   * - allocate
     - unit to memory manager
     - one page popped for the destination or the scratch area
   * - complete
     - unit to scoreboard
     - clean, residue failure, uncorrectable or aborted
   * - reissue
     - scoreboard to unit
     - the same entry, bindings and pages, second attempt
   * - retire
     - scoreboard to memory manager
     - commit or discard, sent when the entry leaves the window
   * - release
     - memory manager to free list
     - pages of a version whose count reached zero, and their charge
   * - kill
     - reliability unit to every agent
     - per-context level, raised by a fault, a quota error or a host abort
   * - job release
     - context manager to memory manager
     - close of a context whose JOB_END has retired

Checked at every state or step:

- Every owned page belongs to a version that is still held, each version owns
  exactly the pages it counts, and allocation never finds the free list empty.
- The pool and the reservations add up to the page count, and no context owns
  more pages than it has charged or charges more than it has reserved.
- Every reference count equals the number of its holders listed above.
- A bind gets the version that program order gives. An issue reads it only
  after its producer has left the window clean, and a running unit still finds
  it held.
- A reissue finds its bound sources, its destination version and its popped
  pages unchanged.
- No unretired reader of a live context sees its version released, FREE
  included.
- Commits of one handle are applied in program order.
- A quota fault hits only a job whose program-order peak at that writer is
  above its declaration.
- A completed context owns no page and has returned its reservation.
- No state other than "every job done" is without a successor. Each rule moves
  an entry, a unit, a page or a job forward and each context runs one job, so
  the state graph has no loop and this check covers every run. A host abort is
  only drawn while the context has work in flight, so an abort can never be
  the only way out of a stuck state.

.. list-table:: Message model size
   :header-rows: 1

   * - Parameter
     - Value
   * - Contexts
     - 2
   * - Handles per context
     - 2, one page each
   * - Pages
     - 4
   * - Units
     - 2 (data DMA, arithmetic)
   * - Window
     - 2 entries, shared
   * - Micro-operations
     - up to 3 per job and 3 over both jobs
   * - Declared peak
     - 1 to 3 pages
   * - Non-clean completions
     - 2, arithmetic unit only
   * - Host aborts
     - 1

The model leaves out:

- a fourth micro-operation, so two jobs of two micro-operations each never run
  together and a job such as LOAD a, STORE a, FREE a, LOAD b is not drawn
  (with 4 over both jobs the model reached 4.1 million states in 256 s on two
  threads with a window of 2, and 6.2 million states with a window of 3);
- residue failures and uncorrectable words on the data DMA (its completions are
  clean or aborted);
- back-to-back jobs on one context, the admission-time quota check and the
  arrival order with more than two contexts;
- binding errors and the undo of a partial bind;
- reuse of version numbers (a version is named by its producer's position) and
  page-list blocks;
- the streamer's twiddle and key bindings, the scrubber and faults in control
  RAMs;
- a host abort while the context has nothing in flight.

It also takes three steps as one. The kill reaches the scoreboard and the
memory manager together, a version is released in the step that drops its last
reference, and the scratch page is freed with the retire. The pipeline model
keeps the one-cycle gap of the kill and the release queue.

Retire and commit pipeline
--------------------------

This section is the specification of the pipeline that the scoreboard and the
memory manager build around their tables. The model implements it as written,
with no stall or bypass beyond those listed here.

.. list-table:: Tables
   :header-rows: 1
   :widths: 22 42 36

   * - Table
     - Content
     - Written by
   * - Handle table
     - per context and handle: latest version, committed version
     - T2
   * - Version table
     - context, producer, reference count, page, committed flag
     - T2, units (page), release engine
   * - Owner table
     - per page: context, version, committed bit
     - unit allocation, T2 (committed bit), release engine
   * - Free list
     - free page numbers
     - release engine (push), units (pop)
   * - Version list
     - free version numbers
     - T1 (pop), release engine (push)
   * - Release queue
     - versions whose count reached zero
     - T2 (push), release engine (pop)
   * - Reservation counters
     - per context: pages reserved and pages charged
     - reservation port (charge), T2 (refund), release engine (credit), close

Every operation that reads and writes the handle table or the counts passes
through one two-stage table pipeline. T1 reads the handle-table entry and the
counts of the versions that the operation names, and pops a version number for
a writer's BIND. T2 writes them back and pushes every version whose count
reaches zero into the release queue.

.. list-table:: Table operations
   :header-rows: 1
   :widths: 18 18 64

   * - Operation
     - Sent by
     - T2 writes
   * - BIND
     - bind port, at dispatch
     - reader: latest version count +1, bound to it. Writer: new version with
       count 2 becomes latest, old latest count -1. FREE: latest cleared,
       count -1
   * - RETIRE, commit
     - retire port
     - source count -1. Writer: new version becomes committed, old committed
       count -1, committed bit on the new page. FREE: committed cleared,
       count -1
   * - RETIRE, discard
     - retire port
     - source count -1, new version count -1, charge refunded if no page was
       popped
   * - SWEEP
     - close
     - latest and committed cleared, each count -1

The cycle rules are:

1. One operation enters T1 per cycle. A RETIRE goes first, then the BIND in the
   bind port, then a SWEEP. Contexts take turns for the SWEEP. The expander is
   stalled while the bind port is full.
2. T1 reads the handle table, the counts and the version list through the
   writes that T2 makes in the same cycle.
3. The version number of a writer is popped in T1. A writer's BIND stays in the
   port while no number is free, counting the number that a BIND already in T1
   will pop.
4. T2 writes each count once, with the sum of its deltas. The retire of an
   in-place operation takes 2 from the old version when it is both the source
   and the committed version.
5. The scoreboard sees the result of T2 from the next cycle on. An entry is
   bound once its BIND has left T2, and issues only after that.
6. The scoreboard sends one retire per cycle, oldest first within a context and
   contexts in turn. The entry leaves the window in that cycle, its RAW, WAW,
   FENCE and JOB_END waits clear from the next cycle, and its RETIRE enters T1
   in the next cycle. An entry that holds no binding and no charge leaves
   without a RETIRE.
7. The scoreboard issues at most one entry per context per cycle. A reissue
   uses no table operation. FREE and FENCE finish in the window once their
   waits clear and then retire like any entry. FENCE binds nothing but still
   passes through the bind port.
8. A unit receives the micro-operation in the cycle after issue and sees a kill
   one cycle after it is raised. The scoreboard takes every unit report in the
   cycle after the unit makes it.
9. The free list has one pop per cycle, and the data DMA has priority. A page
   pushed by the release engine can be popped from the next cycle on.
10. The release engine takes the head of the release queue from the cycle after
    T2 pushed it. It frees the version's page, clears its owner and committed
    bit, credits the charge and then returns the version number.
11. The reservation port takes one writer per cycle, the oldest uncharged
    writer of the favoured context and otherwise of the other context. The
    quota decision uses the state at the start of the cycle. A charge and a
    credit in the same cycle both apply.
12. The memory manager starts to close a context one cycle after its kill is
    raised, or once every entry before its JOB_END has left the window. It then
    returns the unused reservation, and from that cycle a BIND of the context
    binds nothing, a RETIRE of it is a discard and one SWEEP of it is sent.

The RTL may issue up to three entries per cycle, since issue uses no table
operation. Its bind port takes a micro-operation before the BIND has left T2
and returns the result by tag, so the scoreboard does not wait for the BIND
before it dispatches the next entry. Rule 5 still holds, because the entry
stays in the bind phase until its result arrives.

``dv/murphi/sb_mmu_pipeline.m`` fires one rule per clock cycle. The inputs of a
cycle are the context that the arbiters favour, one expander input (a
micro-operation, JOB_END or a host abort) and the unit results, which a
separate rule latches before the cycle. A unit with no result latched keeps
running. The model checks the same properties as the message model, together
with the free list holding each free page exactly once, the committed bit
matching a committed version, and a version number never being handed out
twice or both free and in use. A cycle that changes nothing for every input is
reported as a deadlock.

.. list-table:: Pipeline model size
   :header-rows: 1

   * - Parameter
     - Value
   * - Contexts
     - 2
   * - Handles per context
     - 1, one page per version
   * - Pages
     - 3
   * - Version numbers
     - 2, so a third writer reuses a released number or waits for one
   * - Units
     - 2 (data DMA for LOAD and STORE, NTT in place)
   * - Window
     - 2 entries, shared
   * - Micro-operations
     - up to 3 per job and 3 over both jobs
   * - Declared peak
     - 1 or 2 pages
   * - Non-clean completions
     - 2, on either unit
   * - Host aborts
     - 1

The pipeline model leaves out:

- a fourth micro-operation (with 4 over both jobs and a window of 2 the model
  reached 3.7 million states in 582 s on two threads);
- the split of each table operation into one step per operand limb, with one
  count written per step, the stages behind S1 and a queue that defers the drop
  of the old latest version. ``lmf_mmu_ctl`` works that way, and the control
  pipeline model below covers it with one limb per operand;
- multi-page versions and page-list blocks, and with them the walk that sets
  committed bits and the release of 8 pages per cycle;
- the TLB, scratch pages and MUL between two handles;
- issue of more than one entry per context per cycle, and the NTT unit's queued
  micro-operation;
- JOB_END in the bind port (it is an expander input here);
- resets, and a host abort while the context has nothing in flight.

Control pipeline model
----------------------

``lmf_mmu_ctl`` does not run one table operation per micro-operation. The bind
stepper, the retire stepper and the sweep engine each break their work into
steps, one per operand limb, and every step passes through a four-stage control
pipeline. ``dv/murphi/mmu_ctl_pipeline.m`` models that pipeline cycle by cycle,
with the scoreboard, units and release engine of the pipeline model around it.
The model has one lane, which takes one step per cycle, while the RTL runs a bind lane and a
release lane side by side.

.. list-table:: Control pipeline stages
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - S0
     - The handle row and the bind table word that the step names are read.
   * - S1
     - The handle row and the bind table are written and one count operation
       (increment, drop by 1 or 2, or set) is sent on. A step that changes
       one word of the handle row writes the other back as read. A step whose
       handle row S1 wrote in the last cycle uses that row instead of the RAM
       word.
   * - RD
     - The count RAM is read.
   * - S2
     - The new count is written, with the two writes still ahead of the RAM
       forwarded. A count that drops to zero pushes its version into the
       release queue.

.. list-table:: Steps
   :header-rows: 1
   :widths: 18 18 64

   * - Step
     - Sent by
     - S1 writes
   * - B_SRC
     - bind stepper
     - bind table gets the latest version, count +1
   * - B_DST
     - bind stepper
     - writer: latest word gets the new version, count set to 2, and the old
       latest version goes to the deferred drop queue. FREE: latest word
       cleared, count -1
   * - R_SRC
     - retire stepper
     - source count -1
   * - R_DST
     - retire stepper
     - commit: committed word gets the new version and the old committed
       version drops by 1. Discard: new version count -1. A discarded FREE
       sends no R_DST
   * - SWEEP
     - sweep engine
     - both words cleared. One version mapped twice drops by 2, and of two
       versions the committed one goes to the deferred drop queue
   * - DEC
     - deferred drop queue
     - count -1

The model follows these rules of the RTL:

- One step enters S0 per cycle. Deferred drops go first, then retire steps.
  The SWEEP goes ahead of bind steps, and behind retire steps until one retire
  step has passed it, as the RTL does in a kill. In a job release the RTL lets
  four retire steps pass.
- The bind stepper takes one micro-operation from the port when it is idle and
  opens its slot. If the context is closing at that moment, the slot records
  no operand and no step is sent. A writer's B_DST waits for a version number,
  which it pops when it enters S0. The scoreboard takes the bound entry two
  cycles after the last step has passed S1.
- The retire stepper takes retires in the order they were sent and loads one
  the cycle after it arrives. A retire of an entry with no operand (FENCE, or
  one bound while its context was closing) closes its slot when it arrives and
  never enters the queue. An R_DST carries the commit only if the context
  is not closing when it enters S0. With the last step the slot closes, and the
  charge that no page took goes back.
- The sweep engine takes one closing context at a time. It waits while the
  bind stepper holds a micro-operation of that context, then sends the SWEEP
  and marks the context swept. The SWEEP is sent only if a B_DST of the
  context other than a FREE's has entered S0 since its last SWEEP. Otherwise
  the context is marked swept one cycle after the wait, with no step.
- The memory manager calls a context clean when no slot of it is open and its
  reservation, charge, page count and version count are all zero. A kill is
  acknowledged, and a job release reported, in the cycle after the context is
  both swept and clean. The scoreboard must also hold no entry and no retire of
  it, and no unit may still run for it.
- A reservation request is answered one cycle after it is taken, and the charge
  lands with the answer. A request of a context whose close starts in this
  cycle is held for one cycle, and so is one of a context whose charge lands
  in this cycle. The answer is marked final when nothing retired of the context
  is still in the retire queue, the retire stepper, the control pipeline, the
  deferred drop queue or the release queue. The scoreboard faults the context
  on a final refusal only if the writer is its oldest entry and no retire of
  the context was sent since it asked.

Besides the checks of the pipeline model, the model checks that:

- every count equals the number of its holders once the count operations in
  RD and S2 and the deferred drops have landed;
- no count operation reaches a version whose count is already zero, and the
  deferred drop queue never overflows;
- no charge lands on a slot that has closed;
- when a kill is acknowledged or a job release is reported, no retire of the
  context waits in the port, the queue or the retire stepper, no step of it
  other than its SWEEP is in the control pipeline, no deferred drop or release
  of it waits, no handle of it is mapped and its reservation is back.

.. list-table:: Control pipeline model size
   :header-rows: 1

   * - Parameter
     - Value
   * - Contexts
     - 2
   * - Handles per context
     - 1, one page per version
   * - Pages
     - 2
   * - Version numbers
     - 3, one for each micro-operation
   * - Units
     - 2 (data DMA for LOAD and STORE, NTT in place)
   * - Window
     - 2 entries, shared
   * - Micro-operations
     - up to 3 per job and 3 over both jobs
   * - Declared peak
     - 1 or 2 pages
   * - Non-clean completions
     - 1, on either unit
   * - Host aborts
     - 1

The control pipeline model leaves out:

- a third page and a fourth version number (with 3 pages and 4 numbers the
  model passed 1.2 million states and did not finish in 15 minutes on four
  threads), a fourth micro-operation and the reuse of version numbers;
- operand limbs, scratch steps and MUL between two handles, so every
  micro-operation sends at most two bind steps and two retire steps;
- the count RAM and its forwarding, which are taken as one read, change and
  write in S2 (``mmu_cex_ref_bypass`` tests them);
- failed binds and the undo of a partial bind, the TLB and the directory
  clears that follow a bind;
- the credit checks on the release and deferred drop queues, the handle table
  clear after reset and errors in the control RAMs;
- the scoreboard's request register in front of the reservation port, which
  the model's scoreboard writes directly;
- back-to-back binds and retires. The RTL's bind stepper opens the next
  micro-operation in the cycle in which the current one sends its last step,
  holds up to four more behind the port and returns results by tag, and its retire
  stepper loads the next retire in the cycle in which the current one
  finishes. The model's steppers wait until they are idle, so steps of two
  micro-operations never follow each other in consecutive cycles there. The
  S1 forwarding of the handle row and the count forwarding that make this safe
  are tested by ``mmu_cex_latest_bypass``, ``mmu_cex_ref_bypass`` and the rate
  cases of the ``mmu`` unit test.

Twiddle slot model
------------------

The key and twiddle streamer holds two twiddle slots that every context shares.
An NTT operation asks for a table by its tag (address, length, prime and
degree). ``lmf_key_twid`` binds it to a live slot with that tag, whether the
slot is still filling or ready, or else to a free slot with no binding, where a
fill starts. A request of a context that is being killed is answered at once
with slot 0 and no fill. Each slot counts its bindings in total and per context
(two bits each), and keeps a user set of the contexts that are bound and not
killed. A release from the NTT unit drops one binding of the releasing context,
and the context leaves the user set only with its last binding. A fill with no
user left is dropped, and an error response drops it and sets the slot's error
flag. A dropped fill frees its slot at once and marks its bursts on the bus
dead, and a dead beat is dropped when it returns. A beat is looked up one
cycle before it reaches the slot, as in the RTL, so a beat looked up in the
cycle of the drop arrives live at a free slot. A ready slot is freed with its
last binding. The host invalidate and an uncorrectable
word read from a slot make the slot no longer live, so later requests miss it.

``dv/murphi/key_twiddle_slots.m`` models ``lmf_key_twid`` and the table side
of ``lmf_ntt_ctrl`` cycle by cycle. The NTT unit holds two operations, sends
their requests in acceptance order, reads one table at a time, the older
operation first, and releases a binding in the cycle after the operation
completes. A kill is a level on one context at a time, and the host clears it
once the NTT unit holds no operation of the context. The key master returns
bursts in any order. The beat, the kill, the invalidate and the uncorrectable
read are latched by their own rules before the cycle that takes them. The model
checks that:

- a fill starts only on a slot that holds no binding, a release not yet
  applied included, and no live beat of an earlier fill is written into a
  later one;
- a request waits only while both slots hold a binding, and a slot that holds
  a table always holds one, so no request waits for the bursts of a dropped
  fill;
- no request is bound by its tag to a slot that was invalidated or read with an
  uncorrectable word since its fill started;
- an operation reads its table only from a ready slot with its own tag, from
  the fill it was bound to, with every beat landed;
- an operation that completes without a kill, an error response or an
  uncorrectable word has read its table;
- each answer goes to the operation that asked, and each release drops a
  binding that its context holds;
- the per-context counts equal the operations of each context bound to the slot
  (a release not yet applied included), and the slot count is their sum;
- a context with a binding on a filling slot stays in its user set while it is
  not killed, and no context without a binding is in it;
- every operation completes and every fill ends (a cycle that changes nothing
  for every input is a deadlock).

.. list-table:: Twiddle slot model size
   :header-rows: 1

   * - Parameter
     - Value
   * - Contexts
     - 2
   * - Tags
     - 2
   * - Twiddle slots
     - 2
   * - NTT operations
     - 2 held, 3 over the run
   * - Beats per table
     - 1
   * - Bursts on the bus
     - 3, one per operation
   * - Kills
     - 1
   * - Error responses
     - 1
   * - Invalidates
     - 1
   * - Uncorrectable reads
     - 1

On an earlier version of the model, in which a dropped fill kept its slot until
its bursts had drained, we checked that it catches a fault in each of three
places by changing one line at a time. A slot freed from a dropped fill before
its bursts drain failed on the refill check, a free slot taken without its
binding count failed on the same check, and a tag match that ignores the live
flag bound a request to an invalidated table. Three other changes passed. A ready slot freed on the
binding count of the last cycle behaves the same, because a ready slot is
already freed in the cycle its last binding goes. A kill that
leaves the context in the user set, or a release that drops the user with any
binding, also passes, because an operation completes only once its table is
ready or bad or its context is killed. So a filling slot sees a release only
from a killed operation, and a fill whose users are all killed only costs a
table fetch.

The current model, with dropped fills freed at once and their bursts marked
dead, has not been run, because Rumur is not installed on the machines we
work on now. Its figures below are those of the earlier version.

The twiddle slot model leaves out:

- tables of more than one beat, so a fill is never partly landed when it is
  dropped. With 2 beats, in bursts of one beat, an earlier version of the
  model with fewer checks reached 3.2 million states in 565 s on eight threads
  with no error;
- key limbs, which share the key master but not the slots;
- backpressure on the key master's address channel, the 4 KB burst split and
  the read latency of a slot;
- the scrubbing of slot words and the residues carried with each word.

Rules
-----

The models needed these rules, which Lomami-FHE architecture (Command flow,
Binding at dispatch, Dependency scoreboard and issue) does not state in full. They are part of
the specification of the scoreboard and the memory manager.

1. Binds are applied in dispatch order. The next may be taken before the one
   ahead of it is applied, but its steps read the tables after every step of
   that one. A source is bound to the latest version of its handle, committed
   or not. A bind to the committed version fails at once, because a STORE right
   behind its LOAD finds nothing committed.
2. An entry leaves the window, and releases RAW, WAW, FENCE and JOB_END waits,
   when its retire is sent. The memory manager applies retires in the order
   they were sent.
3. Pages are charged to the writers of a context in program order. The oldest
   uncharged writer asks as soon as it is bound, without waiting for its
   hazards, and its charge covers its destination and scratch pages. A retire
   refunds every charged page that was never popped, the scratch page goes
   back with the retire, and a released version credits its page. A reissue
   charges nothing.
4. A writer that does not fit waits. Its context faults with a quota error
   only when that writer is the oldest uncharged writer and the oldest entry of
   its context that has not retired, no retire of the context waits to be
   applied, no operation of the context is in the table pipeline and no
   version of the context waits in the release queue. Lomami-FHE architecture
   (Dependency scoreboard and issue, Reservations) puts the last three terms on
   the memory manager's answer, which is the same rule.
5. A kill is a per-context level held until the host clears the fault. Units
   abort any micro-operation of a killed context, including one that arrives
   after the kill, and may still pop a page before they abort. Every completion
   of a killed context is discarded, whatever its status. A BIND that reaches
   the table after the memory manager has seen the kill binds nothing.
6. On a kill, every entry that has not issued, and every entry waiting to be
   reissued, leaves through a discarding retire. An entry that holds no
   binding and no charge leaves without one.
7. A context closes at its kill or once JOB_END has retired. The memory manager
   then returns the reservation that is not charged, unmaps every handle and
   applies every later commit of the context as a discard. Credits that arrive
   after that go straight back to the pool. The completion record is written
   when the context has no entry in the window, no retire waiting, no version,
   no charge and no reservation left. The memory manager checks the first two
   terms on its own slot records, because a slot stays open from its bind
   until its retire has been applied. A discarding retire that waits behind
   other contexts' retires therefore holds back the kill acknowledge and the
   job release (mmu_kill_queued_retire). A reservation request of a closing
   context is answered against the peak left after the close, because a
   charge that the close did not count would later be refunded from a peak
   that never held it (mmu_kill_charge_race).
8. A reissue waits for a free unit of the same kind and passes through issue
   but not through the table pipeline. It reuses the bound source versions, the
   destination version and the pages already popped. The entry holds the
   attempt count.
9. A handle may have several versions in flight, one per unretired writer.
   Write after write and the order of retires commit them in program order.
10. A job may be empty (JOB_BEGIN then JOB_END) and completes normally.
11. The cycle rules 1 to 12 of the pipeline above, in particular the T2 to T1
    bypass of the handle table and the counts, and the version number pop in
    T1.
12. The sweep of a closing context waits while a bind of the context is under
    way. A bind that starts while its context is closing binds nothing, but
    one that started before the close sends every step, and its destination
    would be mapped again after the sweep and hold its version for good.
13. The version list must hold more numbers than the versions that can be
    allocated at once. Mapped versions of live contexts hold a page each. The
    versions without a page are the destination and scratch versions of the
    window and, until its sweep, the latest versions that the discarded
    writers of a killed context left mapped.

The models were first written for binding at issue. Of the rules that version
needed, these changed:

- The old rule 1 (an entry counts as retired only once the memory manager has
  applied it) is replaced by rule 2. Nothing in the scoreboard reads the result
  of a commit any more, because every binding is made at dispatch. The order
  that FREE needs is kept by the order of retires, and the close needs rule 7.
- The old rule 2 (write after read released once the reader's BIND was
  applied) is gone with the wait itself. A younger writer is bound after the
  reader and never takes the reader's reference.
- The old rule 3 charged at issue. The charge now comes before issue, and the
  refund of unpopped pages moves to the retire.
- The old rule 4 keeps its terms and adds the retire queue, since an entry now
  leaves the window before its retire is applied.
- The old rule 6 dropped unissued entries with no table operation. They now
  hold bindings from dispatch and must send a discarding retire.
- The old rule 7 waited for every retire before the DROP and returned the
  reservation with the last version. The close now unmaps at once and the
  reservation flows back as pages return.
- The old rule 9 (one version in flight per handle) no longer holds.

Rules 8 and 10 are unchanged. Rule 5 now concerns a BIND that reaches the
table after the kill, where it used to concern one that completed after it, and
the cycle rules follow the bind port and the retire port.

Counterexamples
---------------

Each trace is given in the model's terms, followed by the rule that fixed it.
Every trace that still applies was reproduced by removing its rule from the
current models.

**FREE overtakes the commit** (message model, found first with binding at
issue). Context 0 runs LOAD a, FREE a. LOAD completes clean and leaves the
window, so FREE's write-after-write wait clears and FREE retires too. The
memory manager takes FREE's retire first and finds no committed version of a.
Had a been committed to an older version, the late commit would have mapped a
freed handle and its page would never return. Fixed by rule 2.

**Quota fault with nothing in flight** (message model, found first with binding
at issue). A job declared with 2 pages runs LOAD a three times. Both earlier
LOADs are charged and the first commits, but the second has not issued yet.
The first version lives until the second LOAD commits, so the third LOAD does
not fit, and an oldest-writer rule without the oldest-entry term faults the
job. Fixed by the oldest-entry term of rule 4.

**Quota fault during a release** (both models, found first with binding at
issue). A job declared with 1 page runs LOAD a, FREE a, LOAD a. LOAD completes
and FREE retires, so the second LOAD is the oldest entry. LOAD's commit and
FREE's retire still wait at the memory manager (message model), or the first
version still waits in the release queue (pipeline model), so the page is not
yet credited. The second LOAD does not fit and the job is faulted. The same
happens with LOAD a, LOAD a, NTT a on 2 pages. Fixed by the last three terms of
rule 4.

**Version number handed out twice** (pipeline model, found first with binding
at issue). Context 1 dispatches LOAD and LOAD on consecutive cycles. If the
number were popped in T2, the second BIND would read the head of the version
list in T1 while the first BIND's T2 pops the same number. Both writers get it.
Fixed by popping in T1 (cycle rule 3). In the RTL the steps of one bind pop on
consecutive cycles, so the rule matters even though binds of two
micro-operations never overlap there.

**Lost count update** (pipeline model, found first with binding at issue).
LOAD and LOAD are bound on consecutive cycles. Without the bypass of counts,
the second BIND reads the count of the first LOAD's version in the cycle in
which the first BIND's T2 creates it. It writes one less than the stale value
and the count underflows. Fixed by the T2 to T1 bypass (cycle rule 2).

**Close before the discard is applied** (message model, with binding at issue).
The scoreboard counted a discard as retired once it was sent, and the memory
manager dropped the mappings of the closed context while a version was still in
flight. This no longer applies. The unmap is a count drop like any other, and
the completion record waits for every retire (rule 7). The same sequence now
leads to the next trace.

**Commit after the sweep** (message model, new). Context 0 runs LOAD a. LOAD
completes clean and its commit waits at the memory manager. The host aborts the
context, and the memory manager unmaps every handle at once. The commit is then
applied, maps a to the new version again and holds its page for good, so the
completion record is never written. The same happens when JOB_END's release
reaches the memory manager before the last commit. Fixed by rule 7, which
applies every later commit of a closing context as a discard.

**Stale latest version** (pipeline model, new). LOAD and LOAD of one handle are
bound on consecutive cycles. Without the bypass of the handle table, the second
BIND reads the latest word before the first BIND's T2 writes it, and never
drops the first version's latest reference. That version is never released.
Fixed by the T2 to T1 bypass of the handle table (cycle rule 2).

The control pipeline model finds the same loss through the steps when the S1
forwarding of the handle row is removed. An in-place NTT's B_DST makes its new
version the latest one in S1, while the commit R_DST of the older LOAD reads the
row in S0 in the same cycle. The R_DST then writes the old latest version back
with its new committed word, and the NTT's version loses its latest reference
("reference count and holders disagree").

**Version list runs dry under a sweep** (control pipeline model, new, found
with 3 micro-operations, 3 pages and 2 version numbers). Context 1 runs LOAD,
LOAD, LOAD. The first LOAD commits and the second completes. The bind stepper
starts the third, and the host aborts the context while it waits. The second
LOAD is discarded, but its version stays the latest one of the handle until the
sweep, so both version numbers are held and the third LOAD's B_DST waits for
one. The sweep engine waits for that bind, and only the sweep would return a
number, so nothing moves again. The RTL holds PAGES + 1,024 version numbers.
The kill port names one context at a time, so at most one killed context
leaves such versions, one per destination limb of its writers in the window
(256), and the window's own destination and scratch versions add at most 512.
The list cannot run dry there, and no test was added. The model keeps the same
margin, since its 3 micro-operations allocate at most 3 versions (rule 13).
Note that the comment on ``VERSIONS`` in ``lmf_mmu_top`` assumes that every
mapped version holds a page, which a killed context's discarded latest version
does not.

**Charge after the close starts** (control pipeline model, reproduced by
removing the hold). Context 1's first LOAD is bound and its reservation request
waits at the port when the host aborts the context. In the next cycle the close
starts and the reservation shrinks to the charge, which is 0. Without the hold
the port takes the request in that cycle and answers it against the old
reservation, and the charge lands one cycle later. The context then has 1 page
charged against a reservation of 0, and the refund at its retire would take the
reservation below zero. Fixed by rule 7 (``mmu_kill_charge_race``).

**Acknowledge with a retire queued** (control pipeline model, reproduced by
leaving open slots out of the memory manager's clean test). Context 1
dispatches FENCE, and the host aborts the context while the bind stepper holds
it. The FENCE leaves the window through a discarding retire, and the sweep is
sent. The context has no reservation, charge, page or version left while its
retire still waits in the retire stepper, so without the slots the kill is
acknowledged before the retire is applied. A writer's late commit would land on
a reused context. Fixed by rule 7 (``mmu_kill_queued_retire``).

**Mapping after the sweep** (control pipeline model, reproduced by letting the
sweep engine run while a bind of its context is under way). Context 1 runs
LOAD and NTT. The host aborts the context just after the bind stepper has
started the NTT. The SWEEP enters the pipeline ahead of the NTT's B_DST, which
then maps the NTT's new version as latest. Nothing unmaps it again, so the version and
its count stay, the context is never clean and its kill is never acknowledged.
Fixed by rule 12.

.. list-table:: Directed tests from the counterexamples
   :header-rows: 1
   :widths: 22 22 56

   * - Counterexample
     - Test
     - Stimulus
   * - Close before the discard is applied
     - sb_cex_close_discard
     - Abort a context one cycle after its writer is bound, with the memory
       manager's retire path held busy. The writer must leave through a
       discarding retire, and every page must return before the completion
       record.
   * - FREE overtakes the commit
     - sb_cex_free_after_commit
     - LOAD a followed at once by FREE a, with the commit delayed at the
       memory manager. FREE's retire must be applied after the commit, and a's
       page must return.
   * - Quota fault during a release
     - sb_cex_quota_waw
     - A job declared with 1 page running LOAD a, FREE a, LOAD a, with LOAD's
       commit and FREE's retire applied late. The job must complete with no
       quota error.
   * - Quota fault with nothing in flight, quota fault during a release
     - sb_cex_quota_release
     - A job declared with 2 pages running LOAD a three times, and again
       LOAD a, LOAD a, NTT a, with the release engine busy with another
       context's pages when the last writer becomes oldest. The job must
       complete with no quota error.
   * - Version number handed out twice
     - mmu_cex_vid_back_to_back
     - Binds whose version numbers are popped on consecutive cycles (a writer
       of a run of limbs, and an NTT with its scratch area), with the version
       list nearly empty. Each version must get its own number.
   * - Lost count update
     - mmu_cex_ref_bypass
     - Two writers of one handle bound back to back, and a retire step right
       behind a bind step on the same version. Counts must stay exact, and
       each version must be released once, after its last reference.
   * - Commit after the sweep
     - mmu_cex_commit_after_sweep
     - A clean LOAD's commit sent right behind six eight-limb retires of
       another context, then its context aborted, and again with its JOB_END
       retired and the job release sent at once. The sweep of the LOAD's
       handle must reach the table before the commit step, the commit must be
       applied as a discard, and every page must be back, with the LOAD's page
       unowned, when the kill is acknowledged or the release is reported.
   * - Stale latest version
     - mmu_cex_latest_bypass
     - A destination bind step of handle a in the cycle after the commit step
       of an older writer of a, the same two steps in the opposite order, and
       two writers of a bound on consecutive handshakes. The older version
       must keep its page until the younger writer commits and then be
       released exactly once.
   * - Charge after the close starts
     - mmu_kill_charge_race
     - A two-limb LOAD asks for its reservation while its context is killed,
       with the request moved against the first kill cycle one cycle at a
       time. Whatever the answer, the discarding retire must leave the context
       with no reservation and no charge, and the kill must be acknowledged.
   * - Acknowledge with a retire queued
     - mmu_kill_queued_retire
     - A killed context's FREE, which holds no reference, retires late behind
       six retires of another context. The kill must stay unacknowledged until
       that retire has been applied.

Results
-------

All four models run with ``make model``, which calls ``dv/murphi/run.sh``. The
script generates C with Rumur (four verifier threads), compiles it with
``cc -O2 -mcx16`` and runs each model under a time limit of 600 s
(``MODEL_TIMEOUT``). It fails if Rumur is missing, if a model does not finish
in time or if the checker reports an error or no state count. Its optional
argument sets the output folder, which is ``build/murphi`` by default. The
figures below were measured that way with Rumur v2025.02.02 on a shared 8-core
host, the script limited to 6 cores, at a load average of about 17. The whole
script took 7 min 15 s, including generation and compilation. The
``mmu_ctl_pipeline`` row comes from a later run of that model alone, with the
same commands and three verifier threads.

.. list-table::
   :header-rows: 1

   * - Model
     - Deadlock check
     - States
     - Rules fired
     - Time
     - Result
   * - sb_mmu_messages
     - stuck
     - 519,614
     - 1,638,032
     - 28 s
     - no error
   * - sb_mmu_pipeline
     - stuttering
     - 835,128
     - 5,331,443
     - 131 s
     - no error
   * - mmu_ctl_pipeline
     - stuttering
     - 1,254,535
     - 7,331,604
     - 63 s
     - no error
   * - key_twiddle_slots (earlier version)
     - stuttering
     - 730,824
     - 4,197,592
     - 42 s
     - no error

The ``mmu_ctl_pipeline`` figures are from the model before the SWEEP was made to depend on a
writer's B_DST of its context. The model in its present form has not been run.
