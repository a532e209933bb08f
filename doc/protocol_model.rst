Scratchpad ordering and replay models
=====================================

The scoreboard and the memory manager share one protocol. A writer gets a new
version of its handle in fresh pages. A source version stays allocated until
its last reader has retired. A micro-operation that fails its residue check is
replayed on the versions it was first given, and a killed context gives back
every page. We check this protocol in two Murphi models before the
``lmf_sb_*`` and ``lmf_mmu_*`` RTL is written. Both are sized so that two
contexts meet on a unit, on the window, on the page pool and on the free
list. Idle fields are left undefined, so retired entries, released versions
and free pages each collapse into one state.

The message model covers the exchange between the units, the scoreboard and
the memory manager, with requests taken in any order. The pipeline model
covers the table pipeline that both share, cycle by cycle.

Message model
-------------

``dv/murphi/sb_mmu_messages.m`` holds the expander, the scoreboard window,
the memory manager, two units and the reliability unit's kill. The data DMA
runs LOAD and STORE. The arithmetic unit runs MUL (``d = f(s)``) and the
in-place NTT, which needs one scratch page. The expander draws every job one
micro-operation at a time from LOAD, STORE, MUL, NTT, FREE, FENCE and JOB_END,
reading only handles that are mapped in program order. Each job declares a
peak of 1 to 3 pages when it begins.

A request from the scoreboard to the memory manager waits in its own state,
and the memory manager takes waiting requests in any order, so the model does
not depend on ordered delivery. Replies are taken in the step that produces
them. A message that the receiving side does not expect in its current state
stops the run with an error.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Message
     - From, to
     - Content
   * - issue
     - scoreboard to memory manager
     - BIND request for the entry; the unit is booked and the writer's pages
       are charged to the reservation
   * - bind
     - memory manager to scoreboard and unit
     - source version taken with one reference, new version in flight
   * - allocate
     - unit to memory manager
     - one page popped for the destination or the scratch version
   * - complete
     - unit to scoreboard
     - clean, residue failure, uncorrectable or aborted
   * - reissue
     - scoreboard to unit
     - the same entry, versions and pages, second attempt
   * - retire
     - scoreboard to memory manager
     - commit or discard, or FREE of a handle
   * - commit
     - memory manager to scoreboard
     - retire applied; the entry leaves the window
   * - release
     - memory manager to free list
     - pages of a version whose count reached zero, and their reservation
   * - kill
     - reliability unit to every agent
     - per-context level, raised by a fault, a quota error or a host abort

Checked at every state or step:

- Every owned page belongs to a version that is still held, each version owns
  exactly the pages it counts, and allocation never finds the free list empty.
- A BIND gets the version of the producer that program order gives, and only
  after that producer has committed. A running unit still finds its sources
  held.
- A reissue finds its bound sources, its destination version and its popped
  pages unchanged.
- No unretired reader of a live context sees its version released (FREE and
  WAR).
- A quota fault hits only a job whose program-order peak at that writer is
  above its declaration.
- A closed context owns no page, its reservation is back in full, and the
  pool covers it.
- No state other than "every job done" is without a successor. Each rule moves
  an entry, a unit, a page or a job forward and each context runs one job, so
  the state graph has no loop and this check covers every run. A host abort
  is only drawn while the context has work in flight, so an abort can never be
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
     - 3 entries, shared
   * - Micro-operations
     - up to 3 per job and 4 over both jobs
   * - Declared peak
     - 1 to 3 pages
   * - Non-clean completions
     - 2, arithmetic unit only
   * - Host aborts
     - 1

The model leaves out:

- residue failures and uncorrectable words on the data DMA (its completions
  are clean or aborted), which cut the state space by a factor of five;
- more than three micro-operations in a job or four in a run, so a job such
  as LOAD a, STORE a, FREE a, LOAD b never waits behind another context's
  transfer (sb_cex_quota_waw exercises the same quota rule);
- back-to-back jobs on one context, the admission-time quota check and the
  arrival order with more than two contexts;
- reuse of version numbers (a version is named by its producer's position)
  and page-list blocks;
- the streamer's twiddle and key bindings, the scrubber and faults in control
  RAMs;
- a host abort while the context has nothing in flight.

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
     - per context and handle: current version, version in flight
     - T2
   * - Version table
     - context, reference count, pages, committed flag
     - T2, release engine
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
     - pages left per context
     - issue (charge), release engine (credit)

Every operation that reads and writes the handle table or the counts passes
through one two-stage table pipeline. T1 reads the handle-table entry, the
counts of the versions that the operation names, and pops a version number
for a writer. T2 writes them back and pushes every version whose count reaches
zero into the release queue.

.. list-table:: Table operations
   :header-rows: 1
   :widths: 18 18 64

   * - Operation
     - Sent by
     - T2 writes
   * - BIND
     - issue
     - source count +1, new version with count 1, version in flight
   * - RETIRE, commit
     - completion
     - current version becomes the one in flight, old version and source
       count -1, committed bit on the new pages
   * - RETIRE, discard
     - completion or kill
     - version in flight cleared with count -1, source count -1
   * - FREE
     - issue
     - current version cleared, count -1
   * - DROP
     - close
     - current version cleared, count -1

The cycle rules are:

1. One operation enters T1 per cycle. A waiting RETIRE goes first, then the
   issue selection (BIND or FREE), then a DROP. Contexts take turns within
   each class. An issue that needs the table and loses it stays in the window.
2. T1 reads the handle table, the counts and the version list through the
   writes that T2 makes in the same cycle.
3. The version number of a writer is popped in T1.
4. T2 writes each count once, with the sum of its deltas. The retire of an
   in-place operation takes 2 from the old version.
5. The scoreboard sees the result of T2 from the next cycle on. An entry is
   bound (WAR) once its BIND has left T2 and retired (RAW, WAW, FENCE and
   JOB_END) once its RETIRE or FREE has left T2. Issue has no bypass from T2.
6. The scoreboard selects at most one entry per context per cycle. A reissue
   and a FENCE use no table operation. A FENCE retires at issue once every
   older entry of its context has retired.
7. The unit receives the micro-operation in the cycle after T2 of its BIND,
   and sees a kill one cycle after it is raised.
8. The free list has one pop per cycle, and the data DMA has priority. A page
   pushed by the release engine can be popped from the next cycle on.
9. The scoreboard takes one completion per cycle, alternating between
   contexts. A unit holds an untaken report and stays busy.
10. The release engine takes the head of the release queue from the cycle
    after T2 pushed it. It frees the version's pages, clears their owner and
    committed bit, credits the reservation and then returns the version
    number.
11. A charge at issue and a credit from the release engine in the same cycle
    both apply to the reservation counter.

The RTL may select three entries per cycle, provided that their BINDs enter
T1 one per cycle in selection order.

``dv/murphi/sb_mmu_pipeline.m`` fires one rule per clock cycle. The inputs of
a cycle are the context that the arbiters favour, one expander input (a
micro-operation, JOB_END or a host abort) and the unit results, which a
separate rule latches before the cycle. A unit with no result latched keeps
running. The model checks the same properties as the message model, together
with the free list holding each free page exactly once, the committed bit
matching a committed version, and a version number never being handed out
twice. A cycle that changes nothing for every input is reported as a
deadlock.

.. list-table:: Pipeline model size
   :header-rows: 1

   * - Parameter
     - Value
   * - Contexts
     - 2
   * - Handles per context
     - 1, one page per version
   * - Pages and version numbers
     - 3 each
   * - Units
     - 2 (data DMA for LOAD and STORE, NTT in place)
   * - Window
     - 3 entries, shared
   * - Micro-operations
     - up to 3 per job and 4 over both jobs
   * - Declared peak
     - 1 or 2 pages
   * - Non-clean completions
     - 2, on either unit
   * - Host aborts
     - 1

The pipeline model leaves out:

- multi-page versions and page-list blocks, and with them the walk that sets
  committed bits and the release of 8 pages per cycle;
- the TLB, scratch pages and MUL between two handles;
- issue of more than one entry per context per cycle, and the NTT unit's
  queued micro-operation;
- resets, and a host abort while the context has nothing in flight.

Rules
-----

The models needed these rules, which Lomami-FHE architecture (Command flow,
Ordering and hazards, Memory manager) does not state. They are part of the
specification of the scoreboard and the memory manager.

1. An entry is retired, frees its window slot and releases RAW, WAW, FENCE
   and JOB_END waits only when the memory manager has applied its commit or
   discard. Sending the retire is not enough.
2. WAR releases a younger writer when the memory manager has applied the older
   reader's BIND, so its reference is counted.
3. The reservation is charged at issue with the whole destination and scratch
   count. A released version credits the pages charged for it, whether or not
   the unit popped them. Scratch pages are credited at the final retire. A
   reissue charges nothing.
4. A writer that does not fit waits. Its context faults with a quota error
   only when that writer is the next to be granted pages, is the oldest
   unretired entry of its context, no version of the context waits in the
   release queue, and no operation of the context is in the table pipeline.
5. A kill is a per-context level held until the host clears the fault. Units
   abort any micro-operation of a killed context, including one that arrives
   after the kill. Every completion of a killed context is discarded, whatever
   its status, and so is a BIND that completes after the kill.
6. On a kill, entries that have not issued are dropped with no table
   operation. Entries waiting to be reissued are discarded through a RETIRE,
   so that their references drop.
7. A context closes (JOB_END or fault) when every entry has retired, no unit
   holds its work and no operation of it is in the table pipeline. A DROP then
   removes its mappings. The completion record is written, and the
   reservation goes back to the pool, when the last version of the context
   has left the release engine. The pages are therefore on the free list
   before another job can reserve them.
8. A reissue waits for a free unit of the same kind and passes through issue
   but not through the table pipeline. It reuses the bound source versions,
   the destination version and the pages already popped. The entry holds the
   attempt count.
9. A handle has at most one version in flight. A BIND that finds one is a
   protocol error, which WAW makes unreachable.
10. A job may be empty (JOB_BEGIN then JOB_END) and completes normally.
11. The cycle rules 1 to 11 of the pipeline above, in particular the T2 to T1
    bypass and the version number pop in T1.

The pipeline model also passes when WAR releases at issue instead of at the
end of T2, because no table operation can overtake a BIND in the pipeline.
The message model fails the same change, because there a younger writer's
commit can reach the memory manager before the reader's BIND. We keep rule 2,
which holds in both.

Counterexamples
---------------

Each trace is given in the model's terms, followed by the rule that fixed it.

**Close before the discard is applied** (message model). Context 0 issues
LOAD a and the memory manager binds it. The host aborts context 0, and the
scoreboard discards the entry and counts it retired once the discard is sent.
The context closes, and the memory manager drops the mappings before it takes
the discard, finding a version of a still in flight. Fixed by rule 1.

**FREE overtakes the commit** (message model). LOAD a completes clean and the
scoreboard sends its commit, counting LOAD as retired. FREE a issues at once,
and the memory manager takes FREE first and finds a unmapped. Had a been
mapped to an older version, the commit would have mapped a freed handle and
its page would never return. Fixed by rule 1.

**Quota fault with nothing in flight** (message model). A job declared with
1 page runs LOAD a, FREE a, LOAD a, whose true peak is 1. The first LOAD
completes and its commit waits at the memory manager. FREE a waits on it
(WAW), and the second LOAD does not fit. No entry of the context is at a unit,
so the quota rule of Lomami-FHE architecture (Memory manager) faults the job.
Fixed by rule 4.

**Quota fault during a release** (message model). A job declared with 2 pages
runs LOAD a three times. The second LOAD commits, and the count of the first
version reaches zero, but the release has not yet credited the reservation.
The third LOAD is now the oldest unretired entry and does not fit, so an
oldest-entry rule alone faults the job. Fixed by the release queue and table
pipeline terms of rule 4.

**Version number handed out twice** (pipeline model). Context 1's LOAD BIND is
in T2 and pops version number v1 from the version list. In the same cycle,
context 0's NTT BIND in T1 reads the head of the list, which is still v1. Both
writers get v1. Fixed by popping in T1 (cycle rule 3).

**Lost count update** (pipeline model). STORE a is bound, so version a has a
count of 2. FREE a issues (WAR is satisfied), STORE completes, and FREE and
STORE's RETIRE enter the table pipeline in consecutive cycles. RETIRE reads 2
in T1 in the cycle where FREE's T2 writes 1, and then writes 1. The version
is never released, and JOB_END waits forever. Fixed by the T2 to T1 bypass
(cycle rule 2).

.. list-table:: Directed tests from the counterexamples
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus
   * - sb_cex_close_discard
     - Abort a context one cycle after its writer's BIND is accepted, with the
       memory manager's retire path held busy. The DROP and the completion
       record must follow the discard, and every page must return.
   * - sb_cex_free_after_commit
     - LOAD a followed at once by FREE a, with the commit delayed at the
       memory manager. FREE must reach the memory manager after the commit,
       and a's page must return.
   * - sb_cex_quota_waw
     - A job declared with 1 page running LOAD a, FREE a, LOAD a, with the
       first commit delayed. The job must complete with no quota error.
   * - sb_cex_quota_release
     - A job declared with 2 pages running LOAD a three times, with the
       release engine busy with another context's pages when the third LOAD
       becomes oldest. The job must complete with no quota error.
   * - mmu_cex_vid_back_to_back
     - Writer BINDs from two contexts on consecutive cycles, with the version
       list nearly empty. Each writer must get its own version number.
   * - mmu_cex_ref_bypass
     - STORE a bound, then FREE a and STORE's RETIRE in consecutive table
       cycles in both orders, and two readers of one version binding in
       consecutive cycles. Counts must stay exact, and the version must be
       released once, after its last reference.

Results
-------

Both models run with ``make model``, which calls ``dv/murphi/run.sh``. The
script generates C with Rumur (two verifier threads), compiles it with
``cc -O2 -mcx16`` into ``build/murphi`` and fails unless the checker reports
no error. The figures below were measured that way with Rumur v2025.02.02 on
a shared 8-core host. The whole target took 3 min 27 s, including generation
and compilation.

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
     - 1,965,187
     - 6,947,429
     - 82 s
     - no error
   * - sb_mmu_pipeline
     - stuttering
     - 1,083,843
     - 7,713,959
     - 99 s
     - no error
