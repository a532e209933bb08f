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
