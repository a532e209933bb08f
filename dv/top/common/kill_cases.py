import lmfmodel as m
from lmfmodel import bench as b
from lmfmodel import command as cmd

LANES, PAGES = 16, 256
KILL_BOUND = 5000  # pages back after a fault, Faults and abort step 3
FAULT_ABORT = cmd.FAULT["ABORT"]
FAULT_WATCHDOG = cmd.FAULT["WATCHDOG"]
KILL = b.STATE["KILL"]
FAULTED = b.STATE["FAULTED"]


def new_bench(outdir, seed):
    bench = b.Bench(outdir, LANES, PAGES, seed=seed)
    bench.start()

    # Fixed latencies and no backpressure, so that only the held bursts are slow.
    bench.line("latency data 20 20")
    bench.line("latency key 20 20")
    return bench


def prime_params(bench, degree, index=0):
    q = m.ntt_primes(31, degree, count=index + 1)[index]
    logn = degree.bit_length() - 1
    return q, cmd.ParamSet(logn, [bench.prime(q, m.primitive_root_2n(q, degree), degree)])


def status(state, code=0):
    return state | code << 8


def hold(bench, slot, address, size, cycles):
    bench.line(f"hold {slot} {address:x} {address + size - 1:x} {cycles}")


def watch_read(bench, address, size):
    bench.line(f"watch read {address:x} {address + size:x}")


# AUTO_COEF AFTER A KILLED AUTO_COEF
# Context 9 (N = 4,096) loads a limb and runs two AUTO_COEF from it. Context 4 (N = 1,024) is rung
# ring_delay cycles after that load's first read burst, so its AUTO_COEF is the next operation that
# the permutation unit starts after context 9's. Context 9 is aborted at a different time in every
# round, and context 4's stored limb must be its source under X -> X^0x45F every time.
def auto_coef_sweep_case(outdir, offsets, ring_delay, seed):
    if min(offsets) <= ring_delay:
        raise ValueError("every abort must follow the live context's doorbell")
    bench = new_bench(outdir, seed)
    killed, live = 9, 4
    killed_degree, live_degree = 4096, 1024
    killed_limb, live_limb = 4 * killed_degree, 4 * live_degree
    killed_logn, live_logn = 12, 10

    killed_q, killed_params = prime_params(bench, killed_degree)
    live_q, live_params = prime_params(bench, live_degree)
    killed_param_addr = bench.param_block(killed_params)
    live_param_addr = bench.param_block(live_params)
    killed_in = bench.put_limbs(bench.random_limbs(1, killed_degree, killed_q))
    live_in = bench.put_limbs(bench.random_limbs(len(offsets), live_degree, live_q))
    live_out = bench.buffer(len(offsets) * live_limb, output=True)
    killed_ctx = bench.context(killed)
    live_ctx = bench.context(live)

    for round_index, offset in enumerate(offsets):
        bench.note(f"round {round_index}, abort {offset} cycles after the first read burst")

        # KILLED CONTEXT
        killed_ctx.begin(0x900 + round_index, killed_params, param_addr=killed_param_addr)
        killed_ctx.add(cmd.load(1, killed_in, killed_logn))
        killed_ctx.add(cmd.uop("AUTO_COEF", dst=2, src0=1, logn=killed_logn, imm=0x5A3))
        killed_ctx.add(cmd.uop("AUTO_COEF", dst=3, src0=1, logn=killed_logn, imm=0x1C7))
        killed_job = killed_ctx.end(expect_code=FAULT_ABORT)

        # LIVE CONTEXT
        source = live_in + round_index * live_limb
        output = live_out + round_index * live_limb
        live_ctx.begin(0x400 + round_index, live_params, param_addr=live_param_addr)
        live_ctx.add(cmd.load(5, source, live_logn))
        live_ctx.add(cmd.uop("AUTO_COEF", dst=6, src0=5, logn=live_logn, imm=0x45F))
        live_ctx.add(cmd.store(6, output, live_logn))
        live_job = live_ctx.end()

        # RING, WAIT, ABORT
        # The host writes take a few cycles each, so the abort lands a little after its offset.
        watch_read(bench, killed_in, killed_limb)
        killed_ctx.doorbell()
        bench.line("mark 0 watch 5000")
        bench.wait(ring_delay)
        live_ctx.doorbell()
        bench.wait(offset - ring_delay)
        bench.write(killed_ctx.reg("ABORT"), 1)
        bench.line("mark 1 write")
        bench.line("span 2 1 0")
        bench.line("figure abort_after_first_read 2 -1 0")

        # RECORDS AND DATA
        killed_ctx.wait_record(killed_ctx.fault_record(FAULT_ABORT, killed_job), timeout=20000)
        bench.read(killed_ctx.reg("CTX_STATUS"), status(FAULTED, FAULT_ABORT), 0xFF07)
        killed_ctx.clear_fault()
        live_ctx.wait_record(live_job.record, timeout=20000)
        bench.compare([(output, live_limb)])
        bench.read(live_ctx.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF07)

    bench.read(b.IRQ_STATUS, 1 << (16 + killed) | 1 << live, 1 << (16 + killed) | 1 << live)
    bench.read(b.ERRLOG_STATUS, len(offsets), 0x8000003F)
    bench.save()
    print(f"{len(offsets)} rounds, aborts at {offsets[0]} to {offsets[-1]} cycles after the first "
          f"read burst of context {killed}'s load")


# ABORT OF THE QUEUE HEAD
# Context 2 (A) reserves all but one N = 1,024 limb and runs a LOAD that memory holds. Context 3
# (B) declares two limbs and waits at the head of the admission queue, and context 5 (C) waits
# behind it. B is aborted. With holder_abort, A is aborted 20 cycles later and C declares the
# pages that only A's release can give. Otherwise C fits beside A once B has left the queue.
def queue_head_case(outdir, holder_abort, seed):
    bench = new_bench(outdir, seed)
    degree, logn, limb = 1024, 10, 4096
    holder, head, behind = 2, 3, 5
    held_cycles = 12000
    limb_pages = degree // (4 * LANES)
    holder_peak = PAGES - limb_pages
    behind_peak = holder_peak if holder_abort else limb_pages

    q, params = prime_params(bench, degree)
    holder_param = bench.param_block(params)
    head_param = bench.param_block(params)
    behind_param = bench.param_block(params)
    holder_in, behind_in = (bench.put_limbs(bench.random_limbs(1, degree, q)) for _ in range(2))
    holder_out = bench.buffer(limb, output=True)
    behind_out = bench.buffer(limb, output=True)
    holder_ctx, head_ctx, behind_ctx = (bench.context(c) for c in (holder, head, behind))

    # JOBS
    holder_ctx.begin(0x200, params, peak=holder_peak, param_addr=holder_param)
    holder_ctx.add(cmd.load(0, holder_in, logn))
    for _ in range(56):
        holder_ctx.add(cmd.uop("NOP"))
    holder_ctx.add(cmd.store(0, holder_out, logn))
    holder_job = holder_ctx.end(expect_code=FAULT_ABORT if holder_abort else None)

    head_ctx.begin(0x300, params, peak=2 * limb_pages, param_addr=head_param)
    head_ctx.add(cmd.uop("NOP"))
    head_job = head_ctx.end(expect_code=FAULT_ABORT)

    behind_ctx.begin(0x500, params, peak=behind_peak, param_addr=behind_param)
    behind_ctx.add(cmd.load(0, behind_in, logn))
    behind_ctx.add(cmd.store(0, behind_out, logn))
    behind_job = behind_ctx.end()

    # HOLDER RUNS, HEAD AND FOLLOWER WAIT
    hold(bench, 0, holder_in, limb, held_cycles)
    watch_read(bench, holder_in, limb)
    holder_ctx.doorbell()
    bench.line("mark 0 watch 5000")
    for ctx in (head_ctx, behind_ctx):
        ctx.doorbell()
        bench.poll(ctx.reg("CTX_STATUS"), 0x7, b.STATE["QUEUED"])
    bench.wait(200)
    bench.read(head_ctx.reg("CTX_STATUS"), b.STATE["QUEUED"], 0x7)
    bench.read(behind_ctx.reg("CTX_STATUS"), b.STATE["QUEUED"], 0x7)

    # ABORTS
    # The follower's parameter fetch follows its admission, so its first read marks the admission.
    if holder_abort:
        bench.line(f"drain {holder_ctx.cpl_base:x} {holder_ctx.cpl_base + 64:x}")
        bench.line(f"drain_range {holder_in:x} {holder_in + limb:x}")
        bench.line(f"drain_range {holder_out:x} {holder_out + limb:x}")
    watch_read(bench, behind_param, 64)
    bench.write(head_ctx.reg("ABORT"), 1)
    bench.line("mark 1 write")
    if holder_abort:
        bench.wait(20)
        bench.write(holder_ctx.reg("ABORT"), 1)
        bench.line("mark 2 write")

    # HEAD RECORD
    head_ctx.wait_record(head_ctx.fault_record(FAULT_ABORT, head_job), timeout=KILL_BOUND + 1000)
    bench.line("mark 3 record")
    bench.line(f"figure head_abort_record 3 1 {KILL_BOUND}")
    bench.read(head_ctx.reg("CTX_STATUS"), status(FAULTED, FAULT_ABORT), 0xFF07)

    # FOLLOWER ADMITTED
    # It needs the holder's pages when the holder is aborted, and only the head's exchange
    # otherwise.
    bench.line(f"mark 4 watch {KILL_BOUND + 1000}")
    if holder_abort:
        bench.line(f"figure holder_pages_back 4 2 {KILL_BOUND}")
    else:
        bench.line(f"figure follower_admitted 4 1 {KILL_BOUND}")

    # HOLDER
    # Its held read is still out, so an aborted holder must still be in KILL with its own code, and
    # a live one cannot have completed.
    if holder_abort:
        bench.read(holder_ctx.reg("CTX_STATUS"), status(KILL, FAULT_ABORT), 0xFF07)
        holder_ctx.wait_record(holder_ctx.fault_record(FAULT_ABORT, holder_job), timeout=30000)
        bench.line("mark 5 record")
        bench.line("drain_check")

        # The record waits for the held bursts, whose beats come at most two limbs' worth of
        # cycles after the hold, and then comes within the kill bound.
        record_limit = held_cycles + 2 * limb // 64 + KILL_BOUND
        bench.line(f"figure holder_record_after_read 5 0 {record_limit}")
        bench.read(holder_ctx.reg("CTX_STATUS"), status(FAULTED, FAULT_ABORT), 0xFF07)
    else:
        bench.read(holder_ctx.reg("CPL_INDEX"), 0x10000)
        holder_ctx.wait_record(holder_job.record, timeout=30000)
        bench.compare([(holder_out, limb)])

    # FOLLOWER DONE
    behind_ctx.wait_record(behind_job.record, timeout=30000)
    bench.compare([(behind_out, limb)])
    bench.read(b.ERRLOG_STATUS, 2 if holder_abort else 1, 0x8000003F)

    # HEAD WORKS AGAIN
    head_ctx.clear_fault()
    head_out = bench.buffer(limb, output=True)
    head_ctx.begin(0x301, params, param_addr=head_param)
    head_ctx.add(cmd.load(0, behind_in, logn))
    head_ctx.add(cmd.uop("NEG", dst=1, src0=0, logn=logn))
    head_ctx.add(cmd.store(1, head_out, logn))
    job = head_ctx.end()
    head_ctx.doorbell()
    head_ctx.wait_record(job.record, timeout=20000)
    bench.compare([(head_out, limb)])
    bench.save()
    print(f"holder peak {holder_peak}, head peak {head_job.peak}, follower peak {behind_job.peak}, "
          f"holder read held {held_cycles} cycles")


# FOUR KILLS WITH HELD READS
# Contexts 1, 4, 7 and 10 each load a limb, negate it and then, behind a FENCE, load a limb whose
# reads memory holds. Context 0 runs a chain of additions throughout. Context 13 queues a job
# that fits only once all four have returned their pages, and the four ABORT writes follow back to
# back, settle plus window cycles after the victims are rung.
def four_held_case(outdir, held_cycles, settle, chain, window, seed):
    bench = new_bench(outdir, seed)
    degree, logn, limb = 1024, 10, 4096
    victims, runner, waiter = (1, 4, 7, 10), 0, 13

    q, params = prime_params(bench, degree)
    param_addr = bench.param_block(params)
    waiter_param = bench.param_block(params)
    victim_in = bench.put_limbs(bench.random_limbs(len(victims), degree, q))
    held_in = bench.put_limbs(bench.random_limbs(len(victims), degree, q))
    runner_in = bench.put_limbs(bench.random_limbs(2, degree, q))
    runner_out = bench.buffer(2 * limb, output=True)
    victim_out = bench.buffer(len(victims) * limb, output=True)

    # RUNNER
    # Its ring is larger than the usual 64 slots, so it is placed in the buffer area.
    runner_ctx = bench.context(runner, ring_log=8, ring_base=bench.buffer(64 << 8))
    runner_ctx.begin(0x000, params, param_addr=param_addr)
    runner_ctx.add(cmd.load(0, runner_in, logn, cnt=1, stride=limb))
    for _ in range(chain):
        runner_ctx.add(cmd.uop("ADD", dst=0, src0=0, src1=1, logn=logn))
    runner_ctx.add(cmd.store(0, runner_out, logn, cnt=1, stride=limb))
    runner_job = runner_ctx.end()

    # VICTIMS
    victim_ctxs = [bench.context(c) for c in victims]
    victim_jobs = []
    for k, ctx in enumerate(victim_ctxs):
        ctx.begin(0x100 * ctx.index + 1, params, param_addr=param_addr)
        ctx.add(cmd.load(0, victim_in + k * limb, logn))
        ctx.add(cmd.uop("NEG", dst=1, src0=0, logn=logn))
        ctx.add(cmd.fence())
        ctx.add(cmd.load(2, held_in + k * limb, logn))
        ctx.add(cmd.store(2, victim_out + k * limb, logn))
        victim_jobs.append(ctx.end(expect_code=FAULT_ABORT))
        hold(bench, k, held_in + k * limb, limb, held_cycles)
    victim_peak = victim_jobs[0].peak

    # WAITER
    # Its peak is every page that the runner has not reserved, so it needs all four victims'.
    waiter_ctx = bench.context(waiter)
    waiter_peak = PAGES - runner_job.peak
    waiter_ctx.begin(0xD00, params, peak=waiter_peak, param_addr=waiter_param)
    waiter_ctx.add(cmd.uop("NOP"))
    waiter_job = waiter_ctx.end()

    # START
    runner_ctx.doorbell()
    bench.poll(runner_ctx.reg("CTX_STATUS"), 0x7, b.STATE["RUN"])
    for ctx in victim_ctxs:
        ctx.doorbell()
    bench.wait(settle)
    for k in range(len(victims)):
        bench.line("drain 0 0")
        bench.line(f"drain_range {held_in + k * limb:x} {held_in + (k + 1) * limb:x}")
        bench.line("drain_open 1")
    bench.line("drain 0 0")
    waiter_ctx.doorbell()
    bench.poll(waiter_ctx.reg("CTX_STATUS"), 0x7, b.STATE["QUEUED"])
    bench.wait(window)

    # ABORTS
    watch_read(bench, waiter_param, 64)
    for k, ctx in enumerate(victim_ctxs):
        bench.write(ctx.reg("ABORT"), 1)
        if k == 0:
            bench.line("mark 1 write")
    bench.line("mark 2 write")

    # PAGES BACK
    # Every victim's pages are back by the waiter's admission, which its parameter fetch follows.
    bench.line(f"mark 3 watch {KILL_BOUND + 1000}")
    bench.line(f"figure pages_back_after_last_abort 3 2 {KILL_BOUND}")
    bench.line("span 4 2 1")
    bench.line("figure abort_writes 4 -1 0")
    for ctx in victim_ctxs:
        bench.read(ctx.reg("CTX_STATUS"), status(KILL, FAULT_ABORT), 0xFF07)

    # RUNNER RATE
    # The window before the aborts starts after the victims' last retire, so that it holds the
    # runner alone.
    bench.line(f"context_rate runner_retire_rate {runner} 1 {window} 1")
    bench.line(f"retire_trace 1 {window} {window} 500")

    # ONE RECORD EACH
    for ctx, job in zip(victim_ctxs, victim_jobs):
        ctx.wait_record(ctx.fault_record(FAULT_ABORT, job), timeout=held_cycles + 10000)
    bench.wait(2000)
    done_bits = sum(1 << c for c in victims)
    fault_bits = done_bits << 16
    bench.read(b.IRQ_STATUS, fault_bits, fault_bits | done_bits)
    for ctx in victim_ctxs:
        bench.read(ctx.reg("CPL_INDEX"), 0x10001)
        bench.read(ctx.reg("CTX_STATUS"), status(FAULTED, FAULT_ABORT), 0xFF07)
    runner_ctx.wait_record(runner_job.record, timeout=100000)
    bench.compare([(runner_out, 2 * limb)])
    waiter_ctx.wait_record(waiter_job.record, timeout=20000)
    bench.read(b.ERRLOG_STATUS, len(victims), 0x8000003F)
    bench.save()
    print(f"victim peak {victim_peak}, runner peak {runner_job.peak}, waiter peak {waiter_peak}, "
          f"reads held {held_cycles} cycles, runner chain of {chain} additions")


# WATCHDOG WHILE A KILL DRAINS
# Context 6 (K) is aborted while memory holds its LOAD. Context 8 (W) is admitted just before with
# a budget far below its job, so its watchdog expires while K's read is still held. Context 12
# queues a job that fits only with W's pages. W's next job must run clean.
def watchdog_drain_case(outdir, budget, held_cycles, rounds, seed):
    bench = new_bench(outdir, seed)
    degree, logn, limb = 1024, 10, 4096
    killed, timed, waiter = 6, 8, 12
    timed_peak, waiter_peak = 160, 200

    q, params = prime_params(bench, degree)
    killed_param, timed_param, waiter_param = (bench.param_block(params) for _ in range(3))
    killed_in, timed_in, waiter_in = (bench.put_limbs(bench.random_limbs(1, degree, q))
                                      for _ in range(3))
    timed_out = bench.buffer(2 * limb, output=True)
    waiter_out = bench.buffer(limb, output=True)
    killed_ctx = bench.context(killed)
    timed_ctx = bench.context(timed, wdog=budget)
    waiter_ctx = bench.context(waiter)

    # JOBS
    killed_ctx.begin(0x600, params, param_addr=killed_param)
    killed_ctx.add(cmd.load(0, killed_in, logn))
    for _ in range(20):
        killed_ctx.add(cmd.uop("NOP"))
    killed_job = killed_ctx.end(expect_code=FAULT_ABORT)

    timed_ctx.begin(0x800, params, peak=timed_peak, param_addr=timed_param)
    timed_ctx.add(cmd.load(0, timed_in, logn))
    for _ in range(rounds):
        timed_ctx.add(cmd.uop("NTT_FWD", dst=1, src0=0, logn=logn))
        timed_ctx.add(cmd.uop("NTT_INV", dst=0, src0=1, logn=logn))
    timed_ctx.add(cmd.store(0, timed_out, logn))
    timed_job = timed_ctx.end(expect_code=FAULT_WATCHDOG)

    waiter_ctx.begin(0xC00, params, peak=waiter_peak, param_addr=waiter_param)
    waiter_ctx.add(cmd.load(0, waiter_in, logn))
    waiter_ctx.add(cmd.uop("NEG", dst=1, src0=0, logn=logn))
    waiter_ctx.add(cmd.store(1, waiter_out, logn))
    waiter_job = waiter_ctx.end()

    # KILL WAITS FOR A HELD READ
    hold(bench, 0, killed_in, limb, held_cycles)
    watch_read(bench, killed_in, limb)
    killed_ctx.doorbell()
    bench.line("mark 0 watch 5000")
    watch_read(bench, timed_param, 64)
    timed_ctx.doorbell()
    bench.line("mark 1 watch 5000")
    bench.line(f"drain {killed_ctx.cpl_base:x} {killed_ctx.cpl_base + 64:x}")
    bench.line(f"drain_range {killed_in:x} {killed_in + limb:x}")
    bench.write(killed_ctx.reg("ABORT"), 1)
    bench.line("mark 2 write")

    # WAITER NEEDS THE TIMED JOB'S PAGES
    # The expiry comes at most the budget after the parameter fetch, which follows admission.
    watch_read(bench, waiter_param, 64)
    waiter_ctx.doorbell()
    bench.poll(waiter_ctx.reg("CTX_STATUS"), 0x7, b.STATE["QUEUED"])
    bench.line(f"mark 3 watch {budget + KILL_BOUND + 1000}")
    bench.line(f"figure watchdog_pages_back 3 1 {budget + KILL_BOUND}")
    bench.read(killed_ctx.reg("CTX_STATUS"), status(KILL, FAULT_ABORT), 0xFF07)

    # WATCHDOG RECORD OF THE JOB THAT RAN OVER
    timed_ctx.wait_record(timed_ctx.fault_record(FAULT_WATCHDOG, timed_job), timeout=30000)
    bench.read(timed_ctx.reg("CTX_STATUS"), status(FAULTED, FAULT_WATCHDOG), 0xFF07)
    waiter_ctx.wait_record(waiter_job.record, timeout=30000)
    bench.compare([(waiter_out, limb)])

    # NEXT JOB OF THE SAME CONTEXT
    # Its budget covers a LOAD that may share an ID with the held read.
    timed_ctx.clear_fault()
    bench.write(timed_ctx.reg("WDOG_BUDGET"), held_cycles + 20000)
    timed_ctx.begin(0x801, params, param_addr=timed_param)
    timed_ctx.add(cmd.load(0, timed_in, logn))
    timed_ctx.add(cmd.uop("NEG", dst=1, src0=0, logn=logn))
    timed_ctx.add(cmd.store(1, timed_out + limb, logn))
    job = timed_ctx.end()
    timed_ctx.doorbell()
    timed_ctx.wait_record(job.record, timeout=held_cycles + 20000)
    bench.compare([(timed_out + limb, limb)])

    # KILLED CONTEXT
    killed_ctx.wait_record(killed_ctx.fault_record(FAULT_ABORT, killed_job),
                           timeout=held_cycles + 10000)
    bench.line("drain_check")
    bench.read(b.ERRLOG_STATUS, 2, 0x8000003F)
    bench.save()
    print(f"budget {budget} cycles, {rounds} transform round trips, read held {held_cycles} cycles")


# KILLS BEHIND A FULL WINDOW
# Context 7 (X) maps two limbs and stays in RUN, because its JOB_END is never rung. Contexts 1 to 4
# each put a LOAD whose first burst memory holds and seven in-place NEGs behind it into the window,
# eight entries each, so the window is full. Context 5 (V) is admitted but its LOAD waits for a
# window slot. Context 6 (W) queues a job that fits only with the pages of V and X, and V and X are
# aborted back to back. Neither victim has a burst on the bus, so nothing of theirs waits for the
# held reads.
def full_window_case(outdir, held_cycles, seed):
    bench = new_bench(outdir, seed)
    degree, logn, limb = 1024, 10, 4096
    holder, blockers, victim, waiter = 7, (1, 2, 3, 4), 5, 6

    q, params = prime_params(bench, degree)
    param_addr = bench.param_block(params)
    waiter_param = bench.param_block(params)
    holder_in = bench.put_limbs(bench.random_limbs(1, degree, q))
    blocker_in = bench.put_limbs(bench.random_limbs(len(blockers), degree, q))
    victim_in = bench.put_limbs(bench.random_limbs(1, degree, q))
    waiter_in = bench.put_limbs(bench.random_limbs(1, degree, q))
    blocker_out = bench.buffer(len(blockers) * limb, output=True)
    victim_out = bench.buffer(limb, output=True)
    waiter_out = bench.buffer(limb, output=True)

    # HOLDER
    holder_ctx = bench.context(holder)
    holder_ctx.begin(0x700, params, peak=2 * degree // (4 * LANES), param_addr=param_addr)
    holder_ctx.add(cmd.load(0, holder_in, logn))
    holder_ctx.add(cmd.uop("NEG", dst=1, src0=0, logn=logn))
    held_tail = holder_ctx.tail
    holder_job = holder_ctx.end(expect_code=FAULT_ABORT)

    # BLOCKERS
    blocker_ctxs = [bench.context(c) for c in blockers]
    blocker_jobs = []
    for k, ctx in enumerate(blocker_ctxs):
        source = blocker_in + k * limb
        ctx.begin(0x100 * ctx.index + 1, params, param_addr=param_addr)
        ctx.add(cmd.load(0, source, logn))
        for _ in range(7):
            ctx.add(cmd.uop("NEG", dst=0, src0=0, logn=logn))
        ctx.add(cmd.store(0, blocker_out + k * limb, logn))
        blocker_jobs.append(ctx.end())
        hold(bench, k, source, 1024, held_cycles)

    # VICTIM AND WAITER
    victim_ctx = bench.context(victim)
    victim_ctx.begin(0x500, params, param_addr=param_addr)
    victim_ctx.add(cmd.load(0, victim_in, logn))
    victim_ctx.add(cmd.store(0, victim_out, logn))
    victim_job = victim_ctx.end(expect_code=FAULT_ABORT)

    # The waiter's peak is every page that the blockers have not reserved.
    waiter_ctx = bench.context(waiter)
    waiter_peak = PAGES - sum(job.peak for job in blocker_jobs)
    waiter_ctx.begin(0x600, params, peak=waiter_peak, param_addr=waiter_param)
    waiter_ctx.add(cmd.load(0, waiter_in, logn))
    waiter_ctx.add(cmd.store(0, waiter_out, logn))
    waiter_job = waiter_ctx.end()

    # HOLDER RUNS AND STAYS
    bench.line(f"doorbell {holder} {held_tail}")
    bench.poll(holder_ctx.reg("CTX_STATUS"), 0x7, b.STATE["RUN"])
    bench.wait(300)

    # WINDOW FILLS
    for ctx in blocker_ctxs:
        ctx.doorbell()
    bench.wait(400)
    for k in range(len(blockers)):
        bench.line("drain 0 0")
        bench.line(f"drain_range {blocker_in + k * limb:x} {blocker_in + k * limb + 1024:x}")
        bench.line("drain_open 1")
    bench.line("drain 0 0")

    # VICTIM ADMITTED, ITS LOAD HELD BACK
    bench.line(f"guard {victim_in:x} {victim_in + limb:x}")
    victim_ctx.doorbell()
    bench.poll(victim_ctx.reg("CTX_STATUS"), 0x7, b.STATE["RUN"])
    waiter_ctx.doorbell()
    bench.poll(waiter_ctx.reg("CTX_STATUS"), 0x7, b.STATE["QUEUED"])
    bench.wait(200)
    bench.line("guard_check 0")
    bench.read(holder_ctx.reg("CTX_STATUS"), b.STATE["RUN"], 0x7)
    bench.read(victim_ctx.reg("CTX_STATUS"), b.STATE["RUN"], 0x7)
    bench.read(waiter_ctx.reg("CTX_STATUS"), b.STATE["QUEUED"], 0x7)

    # ABORTS
    watch_read(bench, waiter_param, 64)
    bench.write(victim_ctx.reg("ABORT"), 1)
    bench.line("mark 1 write")
    bench.write(holder_ctx.reg("ABORT"), 1)
    bench.line("mark 2 write")

    # WAITER ADMITTED
    # The timeouts run past the held reads, so that a late event still gives its figure.
    late = held_cycles + 5000
    bench.line(f"mark 3 watch {late}")
    bench.line(f"figure waiter_admitted_after_abort 3 2 {KILL_BOUND}")

    # VICTIM RECORDS
    victim_ctx.wait_record(victim_ctx.fault_record(FAULT_ABORT, victim_job), timeout=late)
    bench.line("mark 4 record")
    bench.line(f"figure victim_record_after_abort 4 1 {KILL_BOUND}")
    holder_ctx.wait_record(holder_ctx.fault_record(FAULT_ABORT, holder_job), timeout=late)
    bench.line("mark 5 record")
    bench.line(f"figure holder_record_after_abort 5 2 {KILL_BOUND}")
    bench.read(victim_ctx.reg("CTX_STATUS"), status(FAULTED, FAULT_ABORT), 0xFF07)
    bench.read(holder_ctx.reg("CTX_STATUS"), status(FAULTED, FAULT_ABORT), 0xFF07)

    # BLOCKERS AND WAITER COMPLETE
    for ctx, job in zip(blocker_ctxs, blocker_jobs):
        ctx.wait_record(job.record, timeout=held_cycles + 20000)
    bench.compare([(blocker_out, len(blockers) * limb)])
    waiter_ctx.wait_record(waiter_job.record, timeout=20000)
    bench.compare([(waiter_out, limb)])

    # ONE RECORD EACH
    bench.wait(1000)
    for ctx in (victim_ctx, holder_ctx):
        bench.read(ctx.reg("CPL_INDEX"), 0x10001)
    fault_bits = (1 << victim | 1 << holder) << 16
    done_bits = sum(1 << c for c in blockers) | 1 << waiter
    bench.read(b.IRQ_STATUS, fault_bits | done_bits)
    bench.read(b.ERRLOG_STATUS, 2, 0x8000003F)
    bench.save()
    print(f"holder peak {holder_job.peak}, blocker peaks {[job.peak for job in blocker_jobs]}, "
          f"victim peak {victim_job.peak}, waiter peak {waiter_peak}, first bursts held "
          f"{held_cycles} cycles")


# A JOB BESIDE FOUR HELD KILLS
# Context 15 runs a job of 224 pages (LOAD, STORE) on the idle block first, for its baseline. Contexts
# 0 to 3 then each map two limbs and, behind a FENCE, load a third whose first burst memory holds.
# Context 15 queues the same job again, which fits only with every victim's pages back, and the four
# victims are aborted back to back. The job's time from admission to its record is held to the
# baseline plus the 1 % that the requirements allow the other contexts' throughput.
def held_loads_live_case(outdir, held_cycles, settle, seed):
    bench = new_bench(outdir, seed)
    degree, logn, limb = 1024, 10, 4096
    victims, live = (0, 1, 2, 3), 15
    live_peak = 224

    q, params = prime_params(bench, degree)
    param_addr = bench.param_block(params)
    live_param = bench.param_block(params)
    victim_in = bench.put_limbs(bench.random_limbs(len(victims), degree, q))
    held_in = bench.put_limbs(bench.random_limbs(len(victims), degree, q))
    live_in = bench.put_limbs(bench.random_limbs(2, degree, q))
    live_out = bench.buffer(2 * limb, output=True)
    victim_out = bench.buffer(len(victims) * limb, output=True)
    live_ctx = bench.context(live)

    def live_job(number, round_index):
        live_ctx.begin(number, params, peak=live_peak, param_addr=live_param)
        live_ctx.add(cmd.load(0, live_in + round_index * limb, logn))
        live_ctx.add(cmd.store(0, live_out + round_index * limb, logn))
        return live_ctx.end()

    # BASELINE ON THE IDLE BLOCK
    # Admission is the first read of the parameter block.
    job = live_job(0xF00, 0)
    watch_read(bench, live_param, 64)
    live_ctx.doorbell()
    bench.line("mark 0 watch 5000")
    live_ctx.wait_record(job.record, timeout=20000)
    bench.line("mark 1 record")
    bench.line("span 2 1 0")
    bench.line("figure live_job_alone 2 -1 0")
    bench.compare([(live_out, limb)])

    # VICTIMS
    victim_ctxs = [bench.context(c) for c in victims]
    victim_jobs = []
    for k, ctx in enumerate(victim_ctxs):
        ctx.begin(0x100 * ctx.index + 1, params, param_addr=param_addr)
        ctx.add(cmd.load(0, victim_in + k * limb, logn))
        ctx.add(cmd.uop("NEG", dst=1, src0=0, logn=logn))
        ctx.add(cmd.fence())
        ctx.add(cmd.load(2, held_in + k * limb, logn))
        ctx.add(cmd.store(2, victim_out + k * limb, logn))
        victim_jobs.append(ctx.end(expect_code=FAULT_ABORT))
        hold(bench, k, held_in + k * limb, 1024, held_cycles)
    reserved = sum(job.peak for job in victim_jobs)
    if live_peak <= PAGES - reserved + (len(victims) - 1) * victim_jobs[0].peak:
        raise ValueError("the live job must need the pages of every victim")

    # HELD READS OUT
    for ctx in victim_ctxs:
        ctx.doorbell()
    bench.wait(settle)
    for k in range(len(victims)):
        bench.line("drain 0 0")
        bench.line(f"drain_range {held_in + k * limb:x} {held_in + k * limb + 1024:x}")
        bench.line("drain_open 1")
    bench.line("drain 0 0")

    # LIVE JOB QUEUED
    job = live_job(0xF01, 1)
    live_ctx.doorbell()
    bench.poll(live_ctx.reg("CTX_STATUS"), 0x7, b.STATE["QUEUED"])
    bench.wait(200)
    bench.read(live_ctx.reg("CTX_STATUS"), b.STATE["QUEUED"], 0x7)

    # ABORTS
    watch_read(bench, live_param, 64)
    for ctx in victim_ctxs:
        bench.write(ctx.reg("ABORT"), 1)
    bench.line("mark 3 write")

    # ADMISSION AND JOB TIME
    # The timeouts run past the held reads, so that a late event still gives its figure.
    bench.line(f"mark 4 watch {held_cycles + 5000}")
    bench.line(f"figure live_admitted_after_last_abort 4 3 {KILL_BOUND}")
    for ctx in victim_ctxs:
        bench.read(ctx.reg("CTX_STATUS"), status(KILL, FAULT_ABORT), 0xFF07)
    live_ctx.wait_record(job.record, timeout=held_cycles + 10000)
    bench.line("mark 5 record")
    bench.line("span 6 5 4")
    bench.line("figure live_job_beside_kills 6 -1 0")
    bench.line("ratio live_job_time 6 2 1")
    bench.compare([(live_out + limb, limb)])

    # ONE RECORD EACH
    for ctx, victim_job in zip(victim_ctxs, victim_jobs):
        ctx.wait_record(ctx.fault_record(FAULT_ABORT, victim_job), timeout=held_cycles + 10000)
    bench.wait(1000)
    for ctx in victim_ctxs:
        bench.read(ctx.reg("CPL_INDEX"), 0x10001)
        bench.read(ctx.reg("CTX_STATUS"), status(FAULTED, FAULT_ABORT), 0xFF07)
    fault_bits = sum(1 << c for c in victims) << 16
    bench.read(b.IRQ_STATUS, fault_bits | 1 << live)
    bench.read(b.ERRLOG_STATUS, len(victims), 0x8000003F)
    bench.save()
    print(f"victim peak {victim_jobs[0].peak}, live peak {live_peak}, first bursts held "
          f"{held_cycles} cycles")


# FIVE KILLS OF THREE CAUSES
# Context 0 runs a chain of additions throughout. Contexts 10, 11 (aborted) and 8 (watchdog) each
# load a limb and, behind a FENCE, a second one whose reads memory holds. Context 12 (aborted) maps
# two limbs and stays in RUN. Context 9 loads a limb whose reads memory answers late, the first with
# SLVERR. Context 13 queues a job that fits only with the pages of contexts 8 and 9, and context 14
# one that needs the aborted contexts' pages as well. The watchdog expires shortly after the SLVERR
# and the aborts follow at once.
def mixed_causes_case(outdir, held_cycles, error_cycles, budget, abort_delay, chain, settle,
                      window, seed):
    bench = new_bench(outdir, seed)
    degree, logn, limb = 1024, 10, 4096
    runner, timed, erred, holder, first_waiter, last_waiter = 0, 8, 9, 12, 13, 14
    drained = (10, 11, timed)
    aborted = (10, 11, holder)
    victims = drained + (erred, holder)
    fault_data = cmd.FAULT["DATA_BUS"]
    slverr = 2

    q, params = prime_params(bench, degree)
    param_addr = bench.param_block(params)
    timed_param = bench.param_block(params)
    first_param = bench.param_block(params)
    last_param = bench.param_block(params)
    runner_in = bench.put_limbs(bench.random_limbs(2, degree, q))
    victim_in = bench.put_limbs(bench.random_limbs(len(drained) + 1, degree, q))
    held_in = bench.put_limbs(bench.random_limbs(len(drained) + 1, degree, q))
    error_in = held_in + len(drained) * limb
    waiter_in = bench.put_limbs(bench.random_limbs(1, degree, q))
    runner_out = bench.buffer(2 * limb, output=True)
    victim_out = bench.buffer(len(drained) * limb, output=True)
    waiter_out = bench.buffer(limb, output=True)

    # RUNNER
    # Its ring is larger than the usual 64 slots, so it is placed in the buffer area.
    runner_ctx = bench.context(runner, ring_log=8, ring_base=bench.buffer(64 << 8))
    runner_ctx.begin(0x000, params, param_addr=param_addr)
    runner_ctx.add(cmd.load(0, runner_in, logn, cnt=1, stride=limb))
    for _ in range(chain):
        runner_ctx.add(cmd.uop("ADD", dst=0, src0=0, src1=1, logn=logn))
    runner_ctx.add(cmd.store(0, runner_out, logn, cnt=1, stride=limb))
    runner_job = runner_ctx.end()

    # VICTIMS
    ctxs = {}
    jobs = {}
    for k, index in enumerate(drained):
        ctx = bench.context(index, wdog=budget if index == timed else 0)
        ctx.begin(0x100 * index + 1, params,
                  param_addr=timed_param if index == timed else param_addr)
        ctx.add(cmd.load(0, victim_in + k * limb, logn))
        ctx.add(cmd.fence())
        ctx.add(cmd.load(1, held_in + k * limb, logn))
        ctx.add(cmd.store(1, victim_out + k * limb, logn))
        ctxs[index] = ctx
        jobs[index] = ctx.end(expect_code=FAULT_WATCHDOG if index == timed else FAULT_ABORT)

    ctx = ctxs[holder] = bench.context(holder)
    ctx.begin(0x100 * holder + 1, params, param_addr=param_addr)
    ctx.add(cmd.load(0, victim_in + len(drained) * limb, logn))
    ctx.add(cmd.uop("NEG", dst=1, src0=0, logn=logn))
    holder_tail = ctx.tail
    jobs[holder] = ctx.end(expect_code=FAULT_ABORT)

    ctx = ctxs[erred] = bench.context(erred)
    ctx.begin(0x100 * erred + 1, params, param_addr=param_addr)
    ctx.add(cmd.load(0, error_in, logn))
    jobs[erred] = ctx.end(expect_code=fault_data)

    hold(bench, 0, held_in, len(drained) * limb, held_cycles)
    hold(bench, 1, error_in, limb, error_cycles)
    bench.line(f"error data 0 {error_in:x} {error_in + 1023:x} {slverr} 2")

    # WAITERS
    # The first keeps its pages to the end, so that the second needs the aborted contexts'.
    reserved = runner_job.peak + sum(job.peak for job in jobs.values())
    first_peak = PAGES - reserved + jobs[timed].peak + jobs[erred].peak
    last_peak = sum(jobs[index].peak for index in aborted)
    first_ctx = bench.context(first_waiter)
    first_ctx.begin(0xD00, params, peak=first_peak, param_addr=first_param)
    first_ctx.add(cmd.uop("NOP"))
    first_tail = first_ctx.tail
    first_job = first_ctx.end()
    last_ctx = bench.context(last_waiter)
    last_ctx.begin(0xE00, params, peak=last_peak, param_addr=last_param)
    last_ctx.add(cmd.load(0, waiter_in, logn))
    last_ctx.add(cmd.store(0, waiter_out, logn))
    last_job = last_ctx.end()

    # START
    # The victims' loads are done before the window that ends at the first fault, so that window
    # holds the runner's work alone.
    runner_ctx.doorbell()
    bench.poll(runner_ctx.reg("CTX_STATUS"), 0x7, b.STATE["RUN"])
    bench.line(f"doorbell {holder} {holder_tail}")
    for index in (10, 11):
        ctxs[index].doorbell()
    watch_read(bench, error_in, 1024)
    ctxs[erred].doorbell()
    bench.line("mark 1 watch 5000")
    watch_read(bench, timed_param, 64)
    ctxs[timed].doorbell()
    bench.line("mark 2 watch 5000")
    bench.wait(settle)
    for k in range(len(drained)):
        bench.line("drain 0 0")
        bench.line(f"drain_range {held_in + k * limb:x} {held_in + (k + 1) * limb:x}")
        bench.line("drain_open 1")
    bench.line("drain 0 0")
    bench.line(f"doorbell {first_waiter} {first_tail}")
    bench.poll(first_ctx.reg("CTX_STATUS"), 0x7, b.STATE["QUEUED"])
    last_ctx.doorbell()
    bench.poll(last_ctx.reg("CTX_STATUS"), 0x7, b.STATE["QUEUED"])
    bench.read(ctxs[holder].reg("CTX_STATUS"), b.STATE["RUN"], 0x7)

    # SLVERR, WATCHDOG, ABORTS
    # The IRQ_MASK writes change nothing and mark when a fault was seen. The budget puts the expiry
    # after the SLVERR, so that each poll starts before its own fault.
    watch_read(bench, first_param, 64)
    bench.poll(ctxs[erred].reg("CTX_STATUS"), 0xFF07, status(KILL, fault_data), 20000)
    bench.write(b.IRQ_MASK, 0)
    bench.line("mark 3 write")
    # The state reads KILL from the expiry, and the code only from the start of the context's own
    # kill, which waits behind the SLVERR's, so the code is read after the aborts.
    bench.poll(ctxs[timed].reg("CTX_STATUS"), 0x7, KILL, 20000)
    bench.write(b.IRQ_MASK, 0)
    bench.line("mark 8 write")
    bench.wait(abort_delay)
    for index in aborted:
        bench.write(ctxs[index].reg("ABORT"), 1)
    bench.line("mark 5 write")
    bench.poll(ctxs[timed].reg("CTX_STATUS"), 0xFF07, status(KILL, FAULT_WATCHDOG), 20000)

    # FAULTS SEEN
    # The context reads KILL from the cycle after its expiry, which comes at most the budget after
    # the parameter fetch, and the poll adds one register read.
    bench.line(f"figure watchdog_kill_seen 8 2 {budget + 50}")
    bench.line("span 7 5 3")
    bench.line("figure aborts_after_slverr_seen 7 -1 0")

    # PAGES BACK
    # The SLVERR comes no earlier than error_cycles after its read address, and the limit allows
    # the rest of the limb's beats after it. The second waiter is admitted after the first,
    # because the queue has no bypass, so its watch is set once the first is seen.
    late = held_cycles + 5000
    bench.line(f"mark 4 watch {late}")
    bench.line(f"figure first_admitted_after_slverr 4 1 {error_cycles + limb // 64 + KILL_BOUND}")
    bench.line(f"figure first_admitted_after_watchdog 4 2 {budget + KILL_BOUND}")
    watch_read(bench, last_param, 64)
    bench.line(f"mark 6 watch {late}")
    bench.line(f"figure last_admitted_after_last_abort 6 5 {KILL_BOUND}")

    # RUNNER RATE
    bench.line(f"context_rate runner_retire_rate {runner} 3 {window} 1")
    bench.line(f"retire_trace 3 {window} {window} 500")

    # ONE RECORD EACH
    for index in victims:
        ctxs[index].wait_record(ctxs[index].fault_record(jobs[index].code, jobs[index]),
                                timeout=late + 5000)
    bench.wait(1000)
    for index in victims:
        bench.read(ctxs[index].reg("CPL_INDEX"), 0x10001)
        bench.read(ctxs[index].reg("CTX_STATUS"), status(FAULTED, jobs[index].code), 0xFF07)

    # SURVIVORS
    last_ctx.wait_record(last_job.record, timeout=20000)
    bench.compare([(waiter_out, limb)])
    bench.line(f"doorbell {first_waiter} {first_ctx.tail}")
    first_ctx.wait_record(first_job.record, timeout=20000)
    runner_ctx.wait_record(runner_job.record, timeout=100000)
    bench.compare([(runner_out, 2 * limb)])
    fault_bits = sum(1 << c for c in victims) << 16
    done_bits = 1 << runner | 1 << first_waiter | 1 << last_waiter
    bench.read(b.IRQ_STATUS, fault_bits | done_bits)
    bench.read(b.ERRLOG_STATUS, len(victims), 0x8000003F)
    bench.read(b.FAULT_COUNT + 4 * 12, 1)
    bench.save()
    print(f"runner peak {runner_job.peak}, victim peaks {[jobs[c].peak for c in victims]}, "
          f"waiter peaks {first_peak} and {last_peak}, reads held {held_cycles} cycles, SLVERR "
          f"after {error_cycles}, budget {budget}")
