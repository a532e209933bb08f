import lmfmodel as m
from lmfmodel import bench as b
from lmfmodel import command as cmd
from lmfmodel.image import BEAT_BYTES

from kill_cases import FAULT_ABORT, FAULTED, KILL, KILL_BOUND, LANES, PAGES, hold, new_bench, \
    prime_params, status, watch_read

PARAM, QUEUED, RUN, END = (b.STATE[name] for name in ("PARAM", "QUEUED", "RUN", "END"))
HALTED = 0x8
HELD_FIELD = 0x1F0000  # CTX_STATUS descriptors held on chip


def ring_range(ctx, first, count):
    return ctx.ring_base + BEAT_BYTES * first, BEAT_BYTES * count


def hold_key(bench, slot, address, size, cycles):
    bench.line(f"hold_key {slot} {address:x} {address + size - 1:x} {cycles}")


def open_check(bench, ranges):
    """Each range must have a burst on the bus now."""
    for address, size in ranges:
        bench.line("drain 0 0")
        bench.line(f"drain_range {address:x} {address + size:x}")
        bench.line("drain_open 1")
    bench.line("drain 0 0")


def chain_job(ctx, number, params, param_addr, source, output, logn, chain):
    ctx.begin(number, params, param_addr=param_addr)
    ctx.add(cmd.load(0, source, logn))
    for _ in range(chain):
        ctx.add(cmd.uop("NEG", dst=0, src0=0, logn=logn))
    ctx.add(cmd.store(0, output, logn))
    return ctx.end()


# RING READS HELD
# Context 0 (runner) runs a chain of in-place negations on the idle block for its baseline. Context
# 5 (quiet) maps three limbs and stays in RUN with no burst. Context 13 (waiter) fetches its job
# while memory holds that fetch, and is halted before it takes its JOB_BEGIN, so it joins the
# admission queue only once the victims hold their pages. Contexts 1 and 2 take their first 16
# descriptors and memory holds the fetch of the rest. Contexts 3 and 4 are admitted behind them and
# memory holds their parameter blocks. The waiter is queued and halted again, so that its
# admission shows as PARAM in CTX_STATUS whatever happens to its parameter fetch, and the five
# contexts are aborted back to back. The runner's same chain is rung once the waiter is admitted,
# and fits beside it without the quiet context's pages.
def ring_held_case(outdir, held_cycles, settle, chain, seed):
    bench = new_bench(outdir, seed)
    degree, logn, limb = 1024, 10, 4096
    runner, quiet, waiter = 0, 5, 13
    ring_victims, param_victims = (1, 2), (3, 4)
    victims = ring_victims + param_victims

    q, params = prime_params(bench, degree)
    param_addr = bench.param_block(params)
    waiter_param = bench.param_block(params)
    held_param = bench.next_param
    bench.next_param += 0x1000
    victim_param = {c: bench.param_block(params, held_param + 0x80 * k)
                    for k, c in enumerate(param_victims)}
    runner_in = bench.put_limbs(bench.random_limbs(2, degree, q))
    victim_in = bench.put_limbs(bench.random_limbs(len(victims) + 1, degree, q))
    runner_out = bench.buffer(2 * limb, output=True)
    victim_out = bench.buffer(len(victims) * limb, output=True)

    # RUNNER ALONE
    # Its ring holds both jobs. A job's time runs from its doorbell to its record.
    runner_ctx = bench.context(runner, ring_log=8, ring_base=bench.buffer(64 << 8))
    job = chain_job(runner_ctx, 0x001, params, param_addr, runner_in, runner_out, logn, chain)
    runner_ctx.doorbell()
    runner_ctx.wait_record(job.record, timeout=100000)
    bench.line("measure 0")
    bench.line("figure runner_job_alone 0 -1 0")
    bench.compare([(runner_out, limb)])

    # QUIET CONTEXT
    quiet_ctx = bench.context(quiet)
    quiet_ctx.begin(0x501, params, param_addr=param_addr)
    quiet_ctx.add(cmd.load(0, victim_in + len(victims) * limb, logn))
    quiet_ctx.add(cmd.uop("NEG", dst=1, src0=0, logn=logn))
    quiet_ctx.add(cmd.uop("NEG", dst=2, src0=1, logn=logn))
    quiet_tail = quiet_ctx.tail
    quiet_job = quiet_ctx.end(expect_code=FAULT_ABORT)

    # VICTIMS
    # A ring victim's job is 19 descriptors, so its second fetch reads slots 16 to 18.
    victim_ctxs = {c: bench.context(c) for c in victims}
    victim_jobs = {}
    for k, c in enumerate(victims):
        ctx = victim_ctxs[c]
        ctx.begin(0x100 * c + 1, params, param_addr=victim_param.get(c, param_addr))
        ctx.add(cmd.load(0, victim_in + k * limb, logn))
        ctx.add(cmd.uop("NEG", dst=1, src0=0, logn=logn))
        ctx.add(cmd.uop("NEG", dst=2, src0=1, logn=logn))
        if c in ring_victims:
            while ctx.tail < 17:
                ctx.add(cmd.uop("NOP"))
        ctx.add(cmd.store(2, victim_out + k * limb, logn))
        victim_jobs[c] = ctx.end(expect_code=FAULT_ABORT)
    held = [ring_range(victim_ctxs[c], 16, 3) for c in ring_victims]
    held.append((held_param, 0x80 * len(param_victims)))

    # WAITER
    # Its peak is every page but the quiet context's and the runner's, so it needs all four
    # victims' pages, and the runner's second job fits beside it.
    waiter_ctx = bench.context(waiter)
    reserved = quiet_job.peak + sum(job.peak for job in victim_jobs.values())
    waiter_peak = PAGES - quiet_job.peak - job.peak
    if waiter_peak <= PAGES - reserved + (len(victims) - 1) * victim_jobs[1].peak:
        raise ValueError("the waiter must need the pages of every victim")
    waiter_ctx.begin(0xD00, params, peak=waiter_peak, param_addr=waiter_param)
    waiter_ctx.add(cmd.uop("NOP"))
    waiter_job = waiter_ctx.end()

    # QUIET CONTEXT MAPS ITS LIMBS
    bench.line(f"doorbell {quiet} {quiet_tail}")
    bench.poll(quiet_ctx.reg("CTX_STATUS"), 0x7, RUN)
    bench.wait(600)

    # WAITER FETCHES, HALTED
    # The fetch is held long enough for the halt to land while it is in flight, so its
    # descriptors are kept and the JOB_BEGIN is not taken.
    address, size = ring_range(waiter_ctx, 0, 3)
    hold(bench, 3, address, size, 400)
    watch_read(bench, address, size)
    waiter_ctx.doorbell()
    bench.line("mark 1 watch 1000")
    bench.write(b.HALT, 1 << waiter)
    bench.poll(waiter_ctx.reg("CTX_STATUS"), HALTED, HALTED)
    bench.read(waiter_ctx.reg("CTX_STATUS"), 3 << 16 | HALTED | b.STATE["IDLE"],
               HELD_FIELD | 0xF)

    # HELD READS OUT
    # The ring victims run before the others are rung, so that their parameter fetches are done.
    for slot, (address, size) in enumerate(held):
        hold(bench, slot, address, size, held_cycles)
    for c in ring_victims:
        victim_ctxs[c].doorbell()
    for c in ring_victims:
        bench.poll(victim_ctxs[c].reg("CTX_STATUS"), 0x7, RUN)
    for c in param_victims:
        victim_ctxs[c].doorbell()
    bench.wait(settle)
    open_check(bench, held[:2] + [(victim_param[c], 64) for c in param_victims])
    for c in ring_victims:
        bench.read(victim_ctxs[c].reg("CTX_STATUS"), RUN, 0x7)
    for c in param_victims:
        bench.read(victim_ctxs[c].reg("CTX_STATUS"), PARAM, 0x7)

    # WAITER QUEUED
    bench.write(b.HALT, 0)
    bench.poll(waiter_ctx.reg("CTX_STATUS"), 0x7, QUEUED)
    bench.write(b.HALT, 1 << waiter)
    bench.wait(200)
    bench.read(waiter_ctx.reg("CTX_STATUS"), QUEUED, 0x7)

    # ABORTS
    for c in victims + (quiet,):
        bench.write(bench.contexts[c].reg("ABORT"), 1)
        if c == victims[0]:
            bench.line("mark 2 write")
    bench.line("mark 3 write")
    bench.line("span 4 3 2")
    bench.line("figure abort_writes 4 -1 0")

    # WAITER ADMITTED
    # The IRQ_MASK write changes nothing and marks the cycle in which PARAM was read.
    bench.poll(waiter_ctx.reg("CTX_STATUS"), 0x7, PARAM, 8000)
    bench.write(b.IRQ_MASK, 0)
    bench.line("mark 5 write")
    bench.line(f"figure waiter_admitted_after_last_abort 5 3 {KILL_BOUND}")
    for c in victims:
        bench.read(victim_ctxs[c].reg("CTX_STATUS"), status(KILL, FAULT_ABORT), 0xFF07)

    # RUNNER BESIDE THE KILLS
    late = held_cycles + 10000
    job = chain_job(runner_ctx, 0x002, params, param_addr, runner_in + limb, runner_out + limb,
                    logn, chain)
    runner_ctx.doorbell()

    # QUIET CONTEXT'S RECORD
    quiet_ctx.wait_record(quiet_ctx.fault_record(FAULT_ABORT, quiet_job), timeout=late)
    bench.line("mark 6 record")
    bench.line(f"figure quiet_record_after_abort 6 3 {KILL_BOUND}")
    bench.read(quiet_ctx.reg("CTX_STATUS"), status(FAULTED, FAULT_ABORT), 0xFF07)

    # RUNNER JOB TIME
    runner_ctx.wait_record(job.record, timeout=late + 100000)
    bench.line("measure 7")
    bench.line("figure runner_job_beside_kills 7 -1 0")
    bench.line("ratio runner_job_time 7 0 1")
    bench.compare([(runner_out, 2 * limb)])

    # ONE RECORD EACH
    for c in victims:
        victim_ctxs[c].wait_record(victim_ctxs[c].fault_record(FAULT_ABORT, victim_jobs[c]),
                                   timeout=late)
    bench.wait(1000)
    for c in victims + (quiet,):
        ctx = bench.contexts[c]
        bench.read(ctx.reg("CPL_INDEX"), 0x10001)
        bench.read(ctx.reg("CTX_STATUS"), status(FAULTED, FAULT_ABORT), 0xFF07)

    # WAITER RUNS
    bench.write(b.HALT, 0)
    waiter_ctx.wait_record(waiter_job.record, timeout=20000)
    fault_bits = sum(1 << c for c in victims + (quiet,)) << 16
    bench.read(b.IRQ_STATUS, fault_bits | 1 << runner | 1 << waiter)
    bench.read(b.ERRLOG_STATUS, len(victims) + 1, 0x8000003F)
    bench.save()
    print(f"victim peak {victim_jobs[1].peak}, quiet peak {quiet_job.peak}, runner peak "
          f"{job.peak}, waiter peak {waiter_peak}, reads held {held_cycles} cycles, runner chain "
          f"of {chain} negations")


# TWIDDLE FILLS HELD
# Context 0 (live) runs two transform round trips on its own prime on the idle block for its
# baseline, and every slot tag is then cleared. Contexts 1 (N = 1,024) and 2 (N = 2,048) each load a
# limb and transform it forward on a table of their own, whose reads memory holds, so both twiddle
# slots wait for held fills. Context 3 loads a limb and transforms it forward on a fourth table, so
# its transform waits for the unit or for a slot and it has no burst on the bus. The three are
# aborted back to back and the live context's same job is rung at once.
def twiddle_held_case(outdir, held_cycles, seed):
    bench = new_bench(outdir, seed)
    live, held_ctxs, waiting = 0, (1, 2), 3
    degrees = {live: 1024, 1: 1024, 2: 2048, waiting: 1024}
    primes = {live: 2, 1: 0, 2: 0, waiting: 1}

    contexts = {}
    params = {}
    param_addr = {}
    inputs = {}
    outputs = {}
    tables = {}
    for c, degree in degrees.items():
        q, params[c] = prime_params(bench, degree, primes[c])
        param_addr[c] = bench.param_block(params[c])
        count = 2 if c == live else 1
        inputs[c] = bench.put_limbs(bench.random_limbs(count, degree, q))
        outputs[c] = bench.buffer(count * 4 * degree, output=True)
        tables[c] = params[c].primes[0].tw_fwd
        contexts[c] = bench.context(c)
    live_param2 = bench.param_block(params[live])
    if len({(degrees[c], primes[c]) for c in degrees}) != len(degrees):
        raise ValueError("every context must have a table of its own")

    def live_job(number, index, param):
        ctx = contexts[live]
        limb = 4 * degrees[live]
        ctx.begin(number, params[live], param_addr=param)
        ctx.add(cmd.load(0, inputs[live] + index * limb, 10))
        for _ in range(2):
            ctx.add(cmd.uop("NTT_FWD", dst=1, src0=0, logn=10))
            ctx.add(cmd.uop("NTT_INV", dst=0, src0=1, logn=10))
        ctx.add(cmd.store(0, outputs[live] + index * limb, 10))
        return ctx.end()

    # LIVE ALONE
    # A job's time runs from its parameter fetch to its record, both times with cold tables.
    job = live_job(0x001, 0, param_addr[live])
    watch_read(bench, param_addr[live], 64)
    contexts[live].doorbell()
    bench.line("mark 0 watch 5000")
    contexts[live].wait_record(job.record, timeout=50000)
    bench.line("mark 1 record")
    bench.line("span 2 1 0")
    bench.line("figure live_job_alone 2 -1 0")
    bench.compare([(outputs[live], 4 * degrees[live])])
    bench.write(b.TW_INVAL, 1)

    # VICTIMS
    jobs = {}
    for c in held_ctxs + (waiting,):
        ctx = contexts[c]
        logn = degrees[c].bit_length() - 1
        ctx.begin(0x100 * c + 1, params[c], param_addr=param_addr[c])
        ctx.add(cmd.load(0, inputs[c], logn))
        ctx.add(cmd.uop("NTT_FWD", dst=1, src0=0, logn=logn))
        ctx.add(cmd.store(1, outputs[c], logn))
        jobs[c] = ctx.end(expect_code=FAULT_ABORT)

    # FILLS HELD
    # Each transform has asked for its table once the table's first burst is seen.
    for slot, c in enumerate(held_ctxs):
        size = b.align(m.table_beats(degrees[c], LANES) * BEAT_BYTES, 64)
        hold_key(bench, slot, tables[c], size, held_cycles)
        bench.line(f"watch key {tables[c]:x} {tables[c] + size:x}")
        contexts[c].doorbell()
        bench.line(f"mark {3 + slot} watch 5000")
    contexts[waiting].doorbell()
    bench.wait(1500)
    open_check(bench, [(tables[c], 64) for c in held_ctxs])
    for c in held_ctxs + (waiting,):
        bench.read(contexts[c].reg("CTX_STATUS"), END, 0x7)

    # ABORTS
    for c in held_ctxs + (waiting,):
        bench.write(contexts[c].reg("ABORT"), 1)
    bench.line("mark 5 write")
    job = live_job(0x002, 1, live_param2)
    watch_read(bench, live_param2, 64)
    contexts[live].doorbell()

    # RECORD OF THE WAITING TRANSFORM
    late = held_cycles + 10000
    contexts[waiting].wait_record(contexts[waiting].fault_record(FAULT_ABORT, jobs[waiting]),
                                  timeout=late)
    bench.line("mark 6 record")
    bench.line(f"figure waiting_record_after_abort 6 5 {KILL_BOUND}")

    # LIVE BESIDE THE KILLS
    bench.line(f"mark 7 watch {late}")
    contexts[live].wait_record(job.record, timeout=late + 20000)
    bench.line("mark 8 record")
    bench.line("span 9 8 7")
    bench.line("figure live_job_beside_kills 9 -1 0")
    bench.line("ratio live_job_time 9 2 1")
    bench.compare([(outputs[live], 2 * 4 * degrees[live])])

    # ONE RECORD EACH
    for c in held_ctxs:
        contexts[c].wait_record(contexts[c].fault_record(FAULT_ABORT, jobs[c]), timeout=late)
    bench.wait(1000)
    for c in held_ctxs + (waiting,):
        bench.read(contexts[c].reg("CPL_INDEX"), 0x10001)
        bench.read(contexts[c].reg("CTX_STATUS"), status(FAULTED, FAULT_ABORT), 0xFF07)
    fault_bits = sum(1 << c for c in held_ctxs + (waiting,)) << 16
    bench.read(b.IRQ_STATUS, fault_bits | 1 << live)
    bench.read(b.ERRLOG_STATUS, 3, 0x8000003F)
    bench.save()
    print(f"tables of N = {[degrees[c] for c in held_ctxs]} held {held_cycles} cycles, waiting "
          f"transform on N = {degrees[waiting]}, live round trips on N = {degrees[live]}")


# NINE KILLS BESIDE BUSY CONTEXTS
# Nine contexts each map as many limbs as the scratchpad leaves them, one LOAD per handle spread
# over the handle range, and stay in RUN. Six contexts each write one handle with an ADD and another
# with a LOAD and free both, over and over, and context 13 queues a job that fits only once every
# victim's pages are back. The nine ABORT writes follow back to back, settle plus window cycles
# after the busy contexts are rung.
def nine_busy_case(outdir, pages, groups, settle, window, seed):
    bench = b.Bench(outdir, LANES, pages, seed=seed)
    bench.start()
    bench.line("latency data 20 20")
    bench.line("latency key 20 20")
    degree, logn, limb = 1024, 10, 4096
    victims = (0, 2, 4, 6, 8, 10, 12, 14, 15)
    busy = (1, 3, 5, 7, 9, 11)
    waiter = 13

    q, params = prime_params(bench, degree)
    param_addr = bench.param_block(params)
    waiter_param = bench.param_block(params)
    victim_in = bench.put_limbs(bench.random_limbs(1, degree, q))
    busy_in = bench.put_limbs(bench.random_limbs(2 * len(busy), degree, q))
    busy_out = bench.buffer(len(busy) * limb, output=True)
    bench.line(f"retire_skip {waiter}")

    # BUSY CONTEXTS
    busy_ctxs = []
    busy_jobs = []
    for k, c in enumerate(busy):
        ctx = bench.context(c, ring_log=8, ring_base=bench.buffer(64 << 8))
        ctx.begin(0x100 * c + 1, params, param_addr=param_addr)
        ctx.add(cmd.load(0, busy_in + 2 * k * limb, logn, cnt=1, stride=limb))
        for _ in range(groups):
            ctx.add(cmd.uop("ADD", dst=2, src0=0, src1=1, logn=logn))
            ctx.add(cmd.load(3, busy_in + 2 * k * limb, logn))
            ctx.add(cmd.free(2))
            ctx.add(cmd.free(3))
        ctx.add(cmd.uop("ADD", dst=2, src0=0, src1=1, logn=logn))
        ctx.add(cmd.store(2, busy_out + k * limb, logn))
        busy_ctxs.append(ctx)
        busy_jobs.append(ctx.end())
    busy_pages = sum(job.peak for job in busy_jobs)

    # VICTIMS
    # The limbs left beside the busy contexts are shared out, the first victims taking one more.
    limb_pages = degree // (4 * LANES)
    limbs = (pages - busy_pages) // limb_pages
    victim_ctxs = []
    victim_jobs = []
    victim_tails = []
    for k, c in enumerate(victims):
        count = limbs // len(victims) + (1 if k < limbs % len(victims) else 0)
        handles = [round(i * 255 / (count - 1)) for i in range(count)]
        ctx = bench.context(c)
        ctx.begin(0x100 * c + 1, params, param_addr=param_addr)
        for handle in handles:
            ctx.add(cmd.load(handle, victim_in, logn))
        victim_tails.append(ctx.tail)
        victim_ctxs.append(ctx)
        victim_jobs.append(ctx.end(expect_code=FAULT_ABORT))
    victim_pages = sum(job.peak for job in victim_jobs)
    smallest = min(job.peak for job in victim_jobs)

    # WAITER
    waiter_ctx = bench.context(waiter)
    waiter_peak = pages - busy_pages
    if waiter_peak <= pages - busy_pages - smallest:
        raise ValueError("the waiter must need the pages of every victim")
    waiter_ctx.begin(0xD00, params, peak=waiter_peak, param_addr=waiter_param)
    waiter_ctx.add(cmd.uop("NOP"))
    waiter_job = waiter_ctx.end()

    # START
    for ctx, tail in zip(victim_ctxs, victim_tails):
        bench.line(f"doorbell {ctx.index} {tail}")
    for ctx in victim_ctxs:
        bench.poll(ctx.reg("CTX_STATUS"), 0x7, RUN)
    for ctx in busy_ctxs:
        ctx.doorbell()
    for ctx in busy_ctxs:
        bench.poll(ctx.reg("CTX_STATUS"), 0x7, RUN)
    waiter_ctx.doorbell()
    bench.poll(waiter_ctx.reg("CTX_STATUS"), 0x7, QUEUED)
    bench.wait(settle + window)
    for ctx in busy_ctxs + victim_ctxs:
        bench.read(ctx.reg("CTX_STATUS"), RUN, 0x7)
    bench.read(waiter_ctx.reg("CTX_STATUS"), QUEUED, 0x7)

    # ABORTS
    watch_read(bench, waiter_param, 64)
    for k, ctx in enumerate(victim_ctxs):
        bench.write(ctx.reg("ABORT"), 1)
        if k == 0:
            bench.line("mark 1 write")
    bench.line("mark 2 write")
    bench.line("span 4 2 1")
    bench.line("figure abort_writes 4 -1 0")

    # PAGES BACK
    # The waiter's parameter fetch follows its admission. The first abort's figure is printed
    # for the spread of the kills and has no limit of its own.
    bench.line(f"mark 3 watch {KILL_BOUND * len(victims)}")
    bench.line(f"figure pages_back_after_last_abort 3 2 {KILL_BOUND}")
    bench.line("figure pages_back_after_first_abort 3 1 0")

    # BUSY RATE
    bench.line(f"retire_rate busy_retire_rate 1 {window} 1")
    bench.line(f"retire_trace 1 {window} {window} 500")

    # ONE RECORD EACH
    # No victim has a burst to drain, so the last record is held to the same bound.
    for k, (ctx, job) in enumerate(zip(victim_ctxs, victim_jobs)):
        ctx.wait_record(ctx.fault_record(FAULT_ABORT, job), timeout=KILL_BOUND * len(victims))
        bench.line(f"mark 5 {'latest' if k else 'record'}")
    bench.line(f"figure last_record_after_last_abort 5 2 {KILL_BOUND}")
    bench.wait(1000)
    for ctx in victim_ctxs:
        bench.read(ctx.reg("CPL_INDEX"), 0x10001)
        bench.read(ctx.reg("CTX_STATUS"), status(FAULTED, FAULT_ABORT), 0xFF07)

    # SURVIVORS
    waiter_ctx.wait_record(waiter_job.record, timeout=20000)
    for ctx, job in zip(busy_ctxs, busy_jobs):
        ctx.wait_record(job.record, timeout=200000)
    bench.compare([(busy_out, len(busy) * limb)])
    fault_bits = sum(1 << c for c in victims) << 16
    done_bits = sum(1 << c for c in busy) | 1 << waiter
    bench.read(b.IRQ_STATUS, fault_bits | done_bits)
    bench.read(b.ERRLOG_STATUS, len(victims), 0x8000003F)
    bench.save()
    print(f"busy peaks {busy_jobs[0].peak}, victim peaks {[job.peak for job in victim_jobs]} "
          f"({victim_pages} pages), waiter peak {waiter_peak}, {groups} rewrite groups per busy "
          f"context")
