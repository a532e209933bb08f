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

We check this protocol in two Murphi models. Both are sized so that two
contexts meet on a unit, on the window, on the page pool and on the free list.
Idle fields are left undefined, so retired entries, released versions and free
pages each collapse into one state. The message model covers the exchange
between the units, the scoreboard and the memory manager, with messages taken
in any order the design allows. The pipeline model covers the table pipeline
that both share, cycle by cycle.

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
operation. It may also hold the bind port until the BIND has left T2, which
``lmf_mmu_bind`` does.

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
  count written per step, a three-stage count pipeline and a queue that defers
  the drop of the old latest version. ``lmf_mmu_ctl`` works that way, and the
  model covers it only as one operation per table slot;
- multi-page versions and page-list blocks, and with them the walk that sets
  committed bits and the release of 8 pages per cycle;
- the TLB, scratch pages and MUL between two handles;
- issue of more than one entry per context per cycle, and the NTT unit's queued
  micro-operation;
- JOB_END in the bind port (it is an expander input here);
- resets, and a host abort while the context has nothing in flight.

Rules
-----

The models needed these rules, which Lomami-FHE architecture (Command flow,
Binding at dispatch, Dependency scoreboard and issue) does not state in full. They are part of
the specification of the scoreboard and the memory manager.

1. Binds are applied in dispatch order, each before the next is taken. A source
   is bound to the latest version of its handle, committed or not. A bind to
   the committed version fails at once, because a STORE right behind its LOAD
   finds nothing committed.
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

Results
-------

Both models run with ``make model``, which calls ``dv/murphi/run.sh``. The
script generates C with Rumur (two verifier threads), compiles it with
``cc -O2 -mcx16`` and fails unless the checker reports no error. Its optional
argument sets the output folder, which is ``build/murphi`` by default. The
figures below were measured that way with Rumur v2025.02.02 on a shared 8-core
host running at a load average of about 40. The whole script took 2 min 31 s,
including generation and compilation.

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
     - 25 s
     - no error
   * - sb_mmu_pipeline
     - stuttering
     - 835,128
     - 5,331,443
     - 91 s
     - no error
