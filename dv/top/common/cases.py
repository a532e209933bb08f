import numpy as np

import lmfmodel as m
from lmfmodel import bench as b
from lmfmodel import command as cmd
from lmfmodel import tfhe


def ext_product_case(outdir, lanes, pages, degree, base_log, levels, in_place, job_number, peak=None):
    """One context, one job: LOAD (a, b), EXT_PRODUCT with the key in the key store, STORE."""
    bench = b.Bench(outdir, lanes, pages, seed=degree)
    rng = bench.rng
    q = m.ntt_primes(31, degree, count=2)[1]
    psi = m.primitive_root_2n(q, degree)
    logn = degree.bit_length() - 1
    limb_bytes = 4 * degree

    # CIPHERTEXT AND KEY
    secret = rng.integers(0, 2, size=degree, dtype=np.uint64)
    message = rng.integers(0, 8, size=degree, dtype=np.uint64) * np.uint64(q // 8)
    a, b_poly = tfhe.rlwe_encrypt(message, secret, q, rng)
    mu = np.zeros(degree, dtype=np.uint64)
    mu[int(rng.integers(0, degree))] = 1
    key = tfhe.rgsw_key_limbs(mu, secret, q, psi, base_log, levels, rng)

    bench.start(microcode=True)
    bench.line("latency data 8 160")
    bench.line("pressure data 70 60 70 60 60")
    bench.line("latency key 8 240")
    bench.line("pressure key 0 0 60 50 0")

    prime = bench.prime(q, psi, degree)
    params = cmd.ParamSet(logn, [prime], base_log, levels)
    input_addr = bench.put_limbs([a, b_poly])
    key_addr = bench.put_limbs(key, key=True)
    output_addr = bench.buffer(2 * limb_bytes, output=True)

    # ONE JOB
    ctx = bench.context(0)
    h_in, h_out, h_scratch = 4, 4 if in_place else 6, 32
    ctx.begin(job_number, params, peak=peak)
    ctx.add(cmd.load(h_in, input_addr, logn, cnt=1, stride=limb_bytes))
    ctx.add(cmd.ext_product(h_in, h_out, h_scratch, key_addr, limb_bytes, pidx=0))
    ctx.add(cmd.store(h_out, output_addr, logn, cnt=1, stride=limb_bytes))
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record)
    bench.compare([(output_addr, 2 * limb_bytes)])

    # The model's result must decrypt to mu times the message before the block is held to it.
    result = bench.data.read_words(output_addr, 2 * degree).reshape(2, degree)
    error = tfhe.centered(m.mod_sub(tfhe.rlwe_phase(result[0], result[1], secret, q),
                                    m.negacyclic_mul_schoolbook(mu, message, q), q), q)
    if np.abs(error).max() >= q // 16:
        raise ValueError(f"model external product does not decrypt, error {np.abs(error).max()}")
    print(f"peak {job.peak} pages, decryption error {np.abs(error).max()} of {q // 16}")

    # STATUS AFTER THE JOB
    bench.read(ctx.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF0F)
    bench.read(ctx.reg("JOB_NUMBER"), job_number)
    bench.read(ctx.reg("RING_HEAD"), ctx.tail)
    bench.read(ctx.reg("CPL_INDEX"), 0x10001)
    bench.read(b.IRQ_STATUS, 1)
    bench.line("irq 0")
    bench.write(b.IRQ_MASK, 1)
    bench.line("irq 1")
    bench.write(b.IRQ_STATUS, 1)
    bench.read(b.IRQ_STATUS, 0)
    bench.line("irq 0")
    bench.read(b.ERRLOG_STATUS, 0)
    bench.line("idle data 16 2000")
    bench.read(b.STATUS, b.STATUS_INIT_DONE | b.STATUS_IDLE)
    bench.save()


# CONTAINMENT
# Context 0 is the victim and context 1 the survivor, each with its own prime and tables so that no
# twiddle slot is shared. Both jobs are rung together and the survivor runs well past the fault.
VICTIM, SURVIVOR = 0, 1
CAUSE_CODE = dict(residue="RESIDUE", uncorr="UNCORR", uncorr_stored="UNCORR", data_read="DATA_BUS", data_write="DATA_BUS",
                  key_read="KEY_BUS", watchdog="WATCHDOG", abort="ABORT", abort_key="ABORT")


def containment_case(outdir, cause, seed):
    lanes, pages, degree, logn = 16, 256, 1024, 10
    limb = 4 * degree
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    bench.start()
    bench.line("latency data 8 160")
    bench.line("pressure data 70 60 70 60 60")
    bench.line("latency key 8 240")
    bench.line("pressure key 0 0 60 50 0")

    primes = m.ntt_primes(31, degree, count=2)
    victim_params, survivor_params = (
        cmd.ParamSet(logn, [bench.prime(q, m.primitive_root_2n(q, degree), degree)]) for q in primes)
    victim_in = bench.put_limbs(bench.random_limbs(2, degree, primes[0]))
    key_limbs = 6 if cause == "abort_key" else 2
    victim_key = bench.put_limbs(bench.random_limbs(key_limbs, degree, primes[0]), key=True)
    survivor_in = bench.put_limbs(bench.random_limbs(1, degree, primes[1]))
    victim_out = bench.buffer(8 * limb, output=True)
    follow_out = bench.buffer(2 * limb, output=True)
    survivor_out = bench.buffer(4 * limb, output=True)
    victim = bench.context(VICTIM, quota=192, wdog=800 if cause == "watchdog" else 0)
    survivor = bench.context(SURVIVOR)
    code = cmd.FAULT[CAUSE_CODE[cause]]

    # VICTIM JOB AND ITS QUEUED FOLLOW-UP
    victim.begin(0x100, victim_params)
    victim.add(cmd.load(0, victim_in, logn, cnt=1, stride=limb))
    victim.add(cmd.uop("KEY_LOAD", dst=4, logn=logn, cnt=key_limbs - 1, addr=victim_key, stride=limb))
    victim.add(cmd.uop("MUL", dst=2, src0=0, src1=1, logn=logn))
    if cause == "residue":
        victim.add(cmd.uop("NTT_FWD", dst=2, src0=2, logn=logn))
    victim.add(cmd.uop("NTT_FWD", dst=3, src0=2, logn=logn))
    for _ in range(7 if cause == "watchdog" else 0):
        victim.add(cmd.uop("NTT_FWD", dst=3, src0=3, logn=logn))
    victim.add(cmd.uop("ADD", dst=6, src0=4, src1=5, logn=logn))
    victim.add(cmd.store(0, victim_out, logn, cnt=6, stride=limb))
    victim_job = victim.end(expect_code=code)
    victim.begin(0x101, victim_params)
    victim.add(cmd.load(0, victim_in, logn))
    victim.add(cmd.store(0, follow_out, logn))
    victim.end()

    # SURVIVOR JOB
    # Three round trips through the transform pair, so the job runs long after the fault.
    survivor.begin(0x200, survivor_params)
    survivor.add(cmd.load(0, survivor_in, logn))
    for _ in range(3):
        survivor.add(cmd.uop("NTT_FWD", dst=1, src0=0, logn=logn))
        survivor.add(cmd.uop("NTT_INV", dst=0, src0=1, logn=logn))
    survivor.add(cmd.store(0, survivor_out, logn, cnt=1, stride=limb))
    survivor_job = survivor.end()

    # FAULT SOURCE
    if cause == "residue":
        bench.line(f"residue ntt {VICTIM} {cmd.OP['NTT_FWD']:x} 2 2")
    elif cause == "uncorr":
        bench.line(f"poison read {VICTIM} {cmd.OP['MUL']:x} 2")
    elif cause == "uncorr_stored":
        bench.line(f"poison load {VICTIM} {cmd.OP['LOAD']:x} 0")
    elif cause == "data_read":
        bench.line(f"error data 0 {victim_in + limb:x} {victim_in + 2 * limb - 1:x} 2 2")
    elif cause == "data_write":
        bench.line(f"error data 0 {victim_out + 5 * limb:x} {victim_out + 6 * limb - 1:x} 2 1")
    elif cause == "abort_key":
        # Slow key reads keep most of the key load on the bus when the abort arrives.
        bench.line("latency key 400 800")
    elif cause == "key_read":
        bench.line(f"error key 0 {victim_key + limb:x} {victim_key + 2 * limb - 1:x} 2")

    # Every burst of the victim must have finished before its record, and none may follow it.
    record = victim.record_address()
    bench.line(f"drain {record:x} {record + b.BEAT_BYTES:x}")
    bench.line(f"drain_range {victim_in:x} {victim_in + 2 * limb:x}")
    bench.line(f"drain_range {victim_out:x} {follow_out + 2 * limb:x}")
    bench.line(f"drain_range {victim_key:x} {victim_key + key_limbs * limb:x}")
    bench.line(f"guard {follow_out:x} {follow_out + 2 * limb:x}")
    if cause == "uncorr_stored":
        # The survivor's load must be over before the victim's starts, because the poison is
        # placed on the first row that the data DMA writes after the victim's LOAD issues.
        survivor.doorbell()
        bench.poll(survivor.reg("CTX_STATUS"), 0x7, b.STATE["RUN"])
        bench.line("idle data 50 20000")
        victim.doorbell()
    else:
        victim.doorbell()
        survivor.doorbell()
    if cause == "abort":
        bench.line("wait_keys 4 20000")
        bench.line("drain_open 0")
        bench.write(victim.reg("ABORT"), 1)
    elif cause == "abort_key":
        bench.line("wait_keys 8 20000")
        bench.line("drain_open 1")
        bench.write(victim.reg("ABORT"), 1)
    victim.wait_record(victim.fault_record(code, victim_job), timeout=100000)
    bench.line("drain_check")
    if cause == "residue":
        bench.line("residue_check 2 1")
        bench.read(b.FAULT_COUNT + 4 * 9, 2)
    elif cause in ("uncorr", "uncorr_stored"):
        bench.line("poison_check")

    # FAULTED STATE
    # The follow-up job's descriptors must have been dropped from the chip as well.
    bench.read(victim.reg("CTX_STATUS"), b.STATE["FAULTED"] | code << 8, 0x1FFF07)
    bench.read(b.IRQ_STATUS, 1 << (16 + VICTIM), 1 << (16 + VICTIM))
    bench.read(b.ERRLOG_ENTRY, 1 << 31 | code << 16 | VICTIM << 8, 0x80FF0F00)

    # SURVIVOR RESULT
    survivor.wait_record(survivor_job.record, timeout=100000)
    bench.compare([(survivor_out, 2 * limb)])
    bench.line("noerror data")
    bench.line("noerror key")

    # CLEAR, FOLLOW-UP DROPPED
    victim.clear_fault()
    bench.read(victim.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF07)
    bench.read(victim.reg("RING_HEAD"), victim.tail)
    bench.line("guard_check 0")

    # EVERY PAGE BACK
    # The survivor's next job declares the whole scratchpad, so it is admitted only once the
    # victim's pages and reservation have returned.
    survivor.begin(0x201, survivor_params, peak=pages)
    survivor.add(cmd.load(0, survivor_in, logn))
    survivor.add(cmd.store(0, survivor_out + 2 * limb, logn))
    job = survivor.end()
    survivor.doorbell()
    survivor.wait_record(job.record, timeout=20000)
    bench.compare([(survivor_out + 2 * limb, limb)])

    # VICTIM WORKS AGAIN
    # The job is four dependent memory round trips of up to 160 cycles each behind random
    # backpressure, so the watchdog case gives it a budget of its own instead of the 800 cycles
    # sized to expire in the transform chain.
    if cause == "watchdog":
        bench.write(victim.reg("WDOG_BUDGET"), 4000)
    victim.begin(0x102, victim_params)
    victim.add(cmd.load(0, victim_in, logn))
    victim.add(cmd.store(0, follow_out, logn))
    job = victim.end()
    victim.doorbell()
    victim.wait_record(job.record, timeout=20000)
    bench.compare([(follow_out, limb)])
    bench.save()
    print(f"{cause}: victim peak {victim_job.peak}, survivor peak {survivor_job.peak} pages, "
          f"fault code {code:#04x}")


# PAGE RELEASE
# Context 0 holds 119 limbs (1,904 pages at 16 lanes) and is aborted in its multiply chain while
# the other contexts extract LWE samples. Context 1 then waits for a job the size of the victim's,
# so its parameter fetch is the first port event that shows the pages back in the pool.
RELEASE_VICTIM, RELEASE_WAITER = 0, 1


def release_case(outdir, others, runs, chain, seed, compare_runs, baseline="victim"):
    lanes, pages, degree, logn = 16, 2048, 1024, 10
    limb = 4 * degree
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    rng = bench.rng
    bench.start(microcode=True)

    # Fixed latencies and no backpressure, so the two phases differ only by the fault.
    bench.line("latency data 40 40")
    bench.line("latency key 60 60")

    q = m.ntt_primes(31, degree, count=2)[1]
    params = cmd.ParamSet(logn, [bench.prime(q, m.primitive_root_2n(q, degree), degree)])
    victim_in = bench.put_limbs(bench.random_limbs(8, degree, q))
    marker = bench.buffer(limb, output=True)
    victim_out = bench.buffer(limb, output=True)
    waiter_out = bench.buffer(limb, output=True)

    # LWE SAMPLES OF THE OTHER CONTEXTS
    secret = rng.integers(0, 2, size=degree, dtype=np.uint64)
    work = []
    for c in range(2, 2 + others):
        message = rng.integers(0, 8, size=degree, dtype=np.uint64) * np.uint64(q // 8)
        inputs = bench.put_limbs(list(tfhe.rlwe_encrypt(message, secret, q, rng)))
        outputs = bench.buffer(3 * runs * limb, output=True)
        work.append((bench.context(c), inputs, outputs))
    victim = bench.context(RELEASE_VICTIM)
    waiter = bench.context(RELEASE_WAITER)

    def victim_job(number, code=None):
        victim.begin(number, params)
        for first in range(0, 118, 8):
            victim.add(cmd.load(first, victim_in, logn, cnt=min(7, 117 - first), stride=limb))
        victim.add(cmd.store(117, marker, logn))
        victim.add(cmd.uop("MUL", dst=118, src0=0, src1=1, logn=logn))
        for _ in range(chain):
            victim.add(cmd.uop("MUL", dst=118, src0=118, src1=1, logn=logn))
        victim.add(cmd.store(118, victim_out, logn))
        return victim.end(expect_code=code)

    # Every phase extracts the same samples, so the phases differ only by the victim.
    firsts = [[int(rng.integers(0, degree - 1)) for _ in range(runs)] for _ in work]

    def other_job(ctx, number, inputs, outputs, starts):
        ctx.begin(number, params)
        ctx.add(cmd.load(4, inputs, logn, cnt=1, stride=limb))
        for run, first in enumerate(starts):
            masks = outputs + 3 * run * limb
            ctx.add(cmd.sample_extract(4, 40, first, 2, masks, limb, masks + 2 * limb, pidx=0))
        return ctx.end()

    # The fault-free phase runs the victim's whole job beside the others (baseline "victim"), or the
    # other contexts alone (baseline "alone"), which holds none of the victim's work at all.
    victim_peak = None
    for phase, fault in ((0, False), (1, True)) if compare_runs else ((1, True),):
        base = 5 * phase
        victim_works = fault or baseline == "victim"

        # VICTIM HOLDS ITS PAGES
        # The others start once the victim's last limb is loaded, and its multiply chain must
        # outlast the register accesses up to the abort.
        if victim_works:
            victim_run = victim_job(0x700 + phase, cmd.FAULT["ABORT"] if fault else None)
            victim_peak = victim_run.peak
            bench.line(f"watch write {marker:x} {marker + limb:x}")
            victim.doorbell()
            bench.line("mark 0 watch 200000")

        # OTHER CONTEXTS
        jobs = [other_job(ctx, 0x710 + 16 * phase + ctx.index, inputs, outputs, starts)
                for (ctx, inputs, outputs), starts in zip(work, firsts)]
        for k, (ctx, _, _) in enumerate(work):
            ctx.doorbell()
            if k == 0:
                bench.line(f"mark {base + 1} write")
        for ctx, _, _ in work:
            bench.poll(ctx.reg("CTX_STATUS"), 0x7, b.STATE["RUN"])

        # WAITING JOB AND ABORT
        if victim_works:
            waiter.begin(0x780 + phase, params, peak=victim_run.peak)
            waiter.add(cmd.load(0, victim_in, logn))
            waiter.add(cmd.store(0, waiter_out, logn))
            waiter_run = waiter.end()
            bench.line(f"watch read {waiter_run.param_addr:x} "
                       f"{waiter_run.param_addr + b.BEAT_BYTES:x}")
            waiter.doorbell()
            bench.poll(waiter.reg("CTX_STATUS"), 0x7, b.STATE["QUEUED"])
        if fault:
            bench.write(victim.reg("ABORT"), 1)
            bench.line(f"mark {base + 2} write")
            bench.line(f"mark {base + 3} watch 20000")
            bench.line(f"figure page_release_cycles {base + 3} {base + 2} 5000")
            victim.wait_record(victim.fault_record(cmd.FAULT["ABORT"], victim_run), timeout=100000)
            victim.clear_fault()
        elif victim_works:
            victim.wait_record(victim_run.record, timeout=100000)
            bench.compare([(marker, limb), (victim_out, limb)])

        # OTHERS FINISH
        for k, ((ctx, _, _), job) in enumerate(zip(work, jobs)):
            ctx.wait_record(job.record, timeout=200000)
            bench.line(f"mark {base + 4} {'latest' if k else 'record'}")
        bench.line(f"span {12 + phase} {base + 4} {base + 1}")
        images = [(outputs, 3 * runs * limb) for _, _, outputs in work]
        if victim_works:
            waiter.wait_record(waiter_run.record, timeout=100000)
            images.append((waiter_out, limb))
        bench.compare(images)
        other_peaks = [job.peak for job in jobs]

    if compare_runs:
        bench.line(f"figure {'others_alone' if baseline == 'alone' else 'others_fault_free'} 12 -1 0")
        bench.line("ratio others_slowdown 13 12 1")
    bench.line("figure others_with_fault 13 -1 0")
    bench.save()
    print(f"victim peak {victim_peak} pages, {others} other contexts with peaks {other_peaks}, "
          f"{pages - victim_peak - sum(other_peaks)} pages spare")


# SHARED TWIDDLE FILL
# Contexts 0 and 1 use one prime and one table, so their transforms bind to one slot. The key
# master is slowed so that the fill is still in flight when context 0 is aborted or the error
# response arrives.
FILL_A, FILL_B = 0, 1


def fill_bursts(address, beats):
    count, beat = 0, 0
    while beat < beats:
        room = (4096 - (address + b.BEAT_BYTES * beat) % 4096) // b.BEAT_BYTES
        beat += min(16, beats - beat, room)
        count += 1
    return count


def shared_fill_case(outdir, seed):
    lanes, pages, degree, logn = 16, 2048, 1024, 10
    limb = 4 * degree
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    bench.start()
    bench.line("latency data 20 20")
    bench.line("latency key 1000 1200")

    q = m.ntt_primes(31, degree)[0]
    prime = bench.prime(q, m.primitive_root_2n(q, degree), degree)
    params = cmd.ParamSet(logn, [prime])
    table = (prime.tw_fwd, prime.tw_fwd + b.BEAT_BYTES * b.table_beats(degree, lanes))
    bursts = fill_bursts(prime.tw_fwd, b.table_beats(degree, lanes))
    inputs = bench.put_limbs(bench.random_limbs(2, degree, q))
    outputs = bench.buffer(6 * limb, output=True)
    contexts = [bench.context(FILL_A), bench.context(FILL_B)]

    def transform(ctx, number, slot, code=None):
        ctx.begin(number, params)
        ctx.add(cmd.load(0, inputs + ctx.index * limb, logn))
        ctx.add(cmd.uop("NTT_FWD", dst=1, src0=0, logn=logn))
        ctx.add(cmd.store(1, outputs + (2 * slot + ctx.index) * limb, logn))
        return ctx.end(expect_code=code)

    # ABORT OF A DURING THE FILL
    # Both loads take about 100 cycles, so both transforms have asked for the table well before
    # the abort. A second fill of the table would show that B lost its binding.
    jobs = [transform(ctx, 0x900 + ctx.index, 0, cmd.FAULT["ABORT"] if ctx.index == FILL_A else None)
            for ctx in contexts]
    bench.line(f"watch key {table[0]:x} {table[1]:x}")
    for ctx in contexts:
        ctx.doorbell()
    bench.line("mark 0 watch 20000")
    bench.wait(400)
    bench.write(contexts[FILL_A].reg("ABORT"), 1)
    contexts[FILL_A].wait_record(contexts[FILL_A].fault_record(cmd.FAULT["ABORT"], jobs[FILL_A]),
                                 timeout=20000)
    contexts[FILL_B].wait_record(jobs[FILL_B].record, timeout=20000)
    bench.line(f"watch_count {bursts}")
    bench.compare([(outputs + FILL_B * limb, limb)])
    contexts[FILL_A].clear_fault()

    # ERROR RESPONSE ON THE SHARED FILL
    # Every burst of the table answers SLVERR, and both contexts are bound when the first answer
    # arrives. The NTT unit completes both transforms with a bus error, which the scoreboard
    # reports as a twiddle fault.
    bench.line(f"error key 0 {table[0]:x} {table[1] - 1:x} 2")
    jobs = [transform(ctx, 0x910 + ctx.index, 1, cmd.FAULT["TWIDDLE"]) for ctx in contexts]
    bench.line(f"watch key {table[0]:x} {table[1]:x}")
    for ctx in contexts:
        ctx.doorbell()
    for ctx, job in zip(contexts, jobs):
        ctx.wait_record(ctx.fault_record(cmd.FAULT["TWIDDLE"], job), timeout=20000)
    bench.line(f"watch_count {bursts}")
    for ctx in contexts:
        bench.read(ctx.reg("CTX_STATUS"), b.STATE["FAULTED"] | cmd.FAULT["TWIDDLE"] << 8, 0x1FFF07)
        ctx.clear_fault()
    bench.line("noerror key")

    # BOTH CONTEXTS AGAIN
    jobs = [transform(ctx, 0x920 + ctx.index, 2) for ctx in contexts]
    for ctx in contexts:
        ctx.doorbell()
    for ctx, job in zip(contexts, jobs):
        ctx.wait_record(job.record, timeout=20000)
    bench.compare([(outputs + 4 * limb, 2 * limb)])
    bench.read(b.ERRLOG_STATUS, 3, 0x3F)
    bench.save()
    print(f"table of {b.table_beats(degree, lanes)} beats in {bursts} bursts")


# POISON LEFT IN RELEASED PAGES
# Context 0 stores a poisoned word with its first limb and faults on it. Context 1 then loads the
# whole scratchpad with slow reads, so it is given the poisoned page and the patrol passes over it
# before the load's data lands.
POISON_OWNER, POISON_REFILL = 0, 1


def poison_refill_case(outdir, seed):
    lanes, pages, degree, logn = 16, 256, 1024, 10
    limb = 4 * degree
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    bench.start()
    bench.line("latency data 8 160")
    bench.line("pressure data 70 60 70 60 60")

    q = m.ntt_primes(31, degree)[0]
    params = cmd.ParamSet(logn, [bench.prime(q, m.primitive_root_2n(q, degree), degree)])
    owner_in = bench.put_limbs(bench.random_limbs(2, degree, q))
    refill_in = bench.put_limbs(bench.random_limbs(8, degree, q))
    owner_out = bench.buffer(limb, output=True)
    refill_out = bench.buffer(16 * limb, output=True)
    owner = bench.context(POISON_OWNER)
    refill = bench.context(POISON_REFILL)

    # OWNER FAULTS ON ITS STORED POISON
    owner.begin(0xA00, params)
    owner.add(cmd.load(0, owner_in, logn, cnt=1, stride=limb))
    owner.add(cmd.uop("MUL", dst=2, src0=0, src1=1, logn=logn))
    owner.add(cmd.store(2, owner_out, logn))
    owner_job = owner.end(expect_code=cmd.FAULT["UNCORR"])
    bench.line(f"poison load {POISON_OWNER} {cmd.OP['LOAD']:x} 0")
    owner.doorbell()
    owner.wait_record(owner.fault_record(cmd.FAULT["UNCORR"], owner_job), timeout=20000)
    bench.line("poison_check")
    owner.clear_fault()
    bench.line("scrub_clear")

    # REFILL OF EVERY PAGE
    # Reads take 6,000 to 8,000 cycles, longer than a patrol pass over 256 pages.
    bench.line("latency data 6000 8000")
    bench.line("pressure data 100 100 100 100 100")
    refill.begin(0xA10, params, peak=pages)
    for first in (0, 8):
        refill.add(cmd.load(first, refill_in, logn, cnt=7, stride=limb))
    refill.add(cmd.store(0, refill_out, logn, cnt=7, stride=limb))
    refill.add(cmd.store(8, refill_out + 8 * limb, logn, cnt=7, stride=limb))
    job = refill.end()
    refill.doorbell()
    refill.wait_record(job.record, timeout=200000)
    bench.line("scrub_check 1")
    bench.compare([(refill_out, 16 * limb)])
    bench.read(refill.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF07)
    bench.read(b.ERRLOG_STATUS, 1, 0x3F)
    bench.save()
    print(f"owner peak {owner_job.peak}, refill peak {job.peak} of {pages} pages")


# MIXED STREAM
# One TFHE prime and secret serve every context of a stream. The mixed stream makes a new selector
# key for each job, and the upset campaign draws its keys from a pool of four made up front, so that
# its jobs share them in key memory.
class TfheStream:
    def __init__(self, bench, degree, base_log, levels, key_pool=False):
        self.bench = bench
        self.rng = bench.rng
        self.degree = degree
        self.logn = degree.bit_length() - 1
        self.limb = 4 * degree
        self.base_log = base_log
        self.levels = levels
        self.q = m.ntt_primes(31, degree, count=2)[1]
        self.psi = m.primitive_root_2n(self.q, degree)
        self.params = cmd.ParamSet(self.logn, [bench.prime(self.q, self.psi, degree)], base_log, levels)
        self.secret = self.rng.integers(0, 2, size=degree, dtype=np.uint64)
        self.monomial_keys = []
        self.selector_keys = []
        if key_pool:
            self.monomial_keys = [self.new_key(None) for _ in range(2)]
            self.selector_keys = [self.new_key(0), self.new_key(1)]

    def ciphertext(self):
        message = self.rng.integers(0, 8, size=self.degree, dtype=np.uint64) * np.uint64(self.q // 8)
        return list(tfhe.rlwe_encrypt(message, self.secret, self.q, self.rng))

    # With bit None the key holds a monomial at a random position, otherwise the constant bit.
    def new_key(self, bit):
        mu = np.zeros(self.degree, dtype=np.uint64)
        mu[int(self.rng.integers(0, self.degree)) if bit is None else 0] = 1 if bit is None else bit
        limbs = tfhe.rgsw_key_limbs(mu, self.secret, self.q, self.psi, self.base_log, self.levels,
                                    self.rng)
        return self.bench.put_limbs(limbs, key=True)

    def selector_key(self, bit):
        if not self.monomial_keys:
            return self.new_key(bit)
        if bit is None:
            return self.monomial_keys[int(self.rng.integers(0, len(self.monomial_keys)))]
        return self.selector_keys[bit]

    def ext_job(self, ctx, number):
        bench, limb, logn = self.bench, self.limb, self.logn
        inputs = bench.put_limbs(self.ciphertext())
        key = self.selector_key(None)
        out = bench.buffer(2 * limb, output=True)
        ctx.begin(number, self.params)
        ctx.add(cmd.load(4, inputs, logn, cnt=1, stride=limb))
        ctx.add(cmd.ext_product(4, 6, 32, key, limb, pidx=0))
        ctx.add(cmd.store(6, out, logn, cnt=1, stride=limb))
        return ctx.end(), [(out, 2 * limb)]

    def cmux_job(self, ctx, number):
        bench, limb, logn = self.bench, self.limb, self.logn
        inputs = bench.put_limbs(self.ciphertext() + self.ciphertext())
        key = self.selector_key(int(self.rng.integers(0, 2)))
        out = bench.buffer(2 * limb, output=True)
        ctx.begin(number, self.params)
        ctx.add(cmd.load(4, inputs, logn, cnt=3, stride=limb))
        ctx.add(cmd.cmux(4, 6, 8, 32, key, limb, pidx=0))
        ctx.add(cmd.store(8, out, logn, cnt=1, stride=limb))
        return ctx.end(), [(out, 2 * limb)]

    def raw_job(self, ctx, number):
        bench, limb, logn = self.bench, self.limb, self.logn
        inputs = bench.put_limbs(bench.random_limbs(2, self.degree, self.q))
        out = bench.buffer(2 * limb, output=True)
        ctx.begin(number, self.params)
        ctx.add(cmd.load(0, inputs, logn, cnt=1, stride=limb))
        ctx.add(cmd.uop("NTT_FWD", dst=2, src0=0, logn=logn))
        ctx.add(cmd.uop("NTT_FWD", dst=3, src0=1, logn=logn))
        ctx.add(cmd.uop("MUL", dst=4, src0=2, src1=3, logn=logn))
        ctx.add(cmd.uop("NTT_INV", dst=5, src0=4, logn=logn))
        ctx.add(cmd.uop("ADD", dst=6, src0=5, src1=0, logn=logn))
        ctx.add(cmd.uop("SUB", dst=7, src0=6, src1=1, logn=logn))
        ctx.add(cmd.store(6, out, logn, cnt=1, stride=limb))
        return ctx.end(), [(out, 2 * limb)]


# Every context runs an external product, a CMUX or a chain of raw micro-operations, some with a
# follow-up job, and the doorbells are rung in a random order.
def mixed_case(outdir, contexts, seed):
    lanes, pages, degree = 16, 2048, 1024
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    rng = bench.rng
    bench.start(microcode=True)
    bench.line("latency data 8 200")
    bench.line("pressure data 70 60 70 60 60")
    bench.line("latency key 8 240")
    bench.line("pressure key 0 0 60 50 0")
    stream = TfheStream(bench, degree, base_log=7, levels=2)

    # JOBS
    kinds = [stream.ext_job, stream.cmux_job, stream.raw_job, stream.raw_job] * ((contexts + 3) // 4)
    kinds = [kinds[k] for k in rng.permutation(contexts)]
    runs = []
    rings = [bench.context(c) for c in range(contexts)]
    for c, ctx in enumerate(rings):
        for number in range(1 + int(rng.integers(0, 2))):
            job, regions = kinds[c](ctx, 0xB00 + 16 * c + number)
            runs.append((ctx, job, regions))

    # DOORBELLS IN RANDOM ORDER
    for c in rng.permutation(contexts):
        rings[c].doorbell()
        bench.wait(int(rng.integers(0, 200)))
    for ctx, job, _ in runs:
        ctx.wait_record(job.record, timeout=400000)
    bench.compare([region for _, _, regions in runs for region in regions])
    bench.read(b.ERRLOG_STATUS, 0)
    bench.line("idle data 16 4000")
    bench.save()
    print(f"{len(runs)} jobs on {contexts} contexts, peaks {[job.peak for _, job, _ in runs]}")


# PAGE RELEASE BESIDE FIFTEEN CONTEXTS
# Context 0 loads 119 limbs (1,904 pages at 16 lanes) and then waits for descriptors that are never
# rung, so it holds its pages without using a unit. The other fifteen contexts run jobs of raw
# micro-operations on one limb, a LOAD, a chain of in-place MUL and ADD and a STORE. Each job
# declares 32 pages, so four of them run at once in the 144 pages that context 0 leaves, and four
# chains keep the MAU busy. Their retire rate is then set by the MAU rather than by the number of
# jobs that the freed pages let in after the abort.
BUSY_VICTIM = 0


def release_busy_case(outdir, jobs, chain, settle, window, seed):
    lanes, pages, degree, logn = 16, 2048, 1024, 10
    limb = 4 * degree
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    rng = bench.rng
    bench.start()

    # Fixed latencies and no backpressure, so the two windows differ only by the fault.
    bench.line("latency data 40 40")
    bench.line("latency key 60 60")

    q = m.ntt_primes(31, degree, count=2)[1]
    params = cmd.ParamSet(logn, [bench.prime(q, m.primitive_root_2n(q, degree), degree)])
    param_addr = bench.param_block(params)
    victim_in = bench.put_limbs(bench.random_limbs(8, degree, q))
    marker = bench.buffer(limb, output=True)
    victim = bench.context(BUSY_VICTIM)
    others = [bench.context(c) for c in range(1, 16)]

    # VICTIM HOLDS ITS PAGES
    # Its JOB_END stays behind the rung tail, so the job is live until the abort.
    victim.begin(0xC00, params, param_addr=param_addr)
    for first in range(0, 119, 8):
        victim.add(cmd.load(first, victim_in, logn, cnt=min(7, 118 - first), stride=limb))
    victim.add(cmd.store(118, marker, logn))
    held = victim.tail
    victim_job = victim.end(expect_code=cmd.FAULT["ABORT"])
    bench.line(f"watch write {marker:x} {marker + limb:x}")
    bench.line(f"doorbell {victim.index} {held}")
    bench.line("mark 0 watch 200000")

    # OTHER CONTEXTS
    # Every job shares one parameter block, because a block per job would run past the parameter
    # area into the input limbs.
    runs = []
    for ctx in others:
        for number in range(jobs):
            source = bench.put_limbs(bench.random_limbs(1, degree, q))
            output = bench.buffer(limb, output=True)
            ctx.begin(0xC10 + 16 * ctx.index + number, params, param_addr=param_addr)
            ctx.add(cmd.load(0, source, logn))
            for step in range(chain):
                ctx.add(cmd.uop("MUL" if step % 2 == 0 else "ADD", dst=0, src0=0, src1=0, logn=logn))
            ctx.add(cmd.store(0, output, logn))
            runs.append((ctx, ctx.end(), output))
    bench.line(f"retire_skip {BUSY_VICTIM}")
    for ctx in rng.permutation(others):
        ctx.doorbell()

    # FAULT AND RELEASE
    # Slot 1 holds the abort, slot 2 the kill_done pulse of the reliability unit, whose definition
    # includes the release of every page, and slot 3 the address handshake of the fault record.
    bench.wait(settle)
    bench.write(victim.reg("ABORT"), 1)
    bench.line("mark 1 write")
    bench.line("mark 2 kill_done 20000")
    bench.line("figure page_release_cycles 2 1 5000")
    victim.wait_record(victim.fault_record(cmd.FAULT["ABORT"], victim_job), timeout=20000)
    bench.line("mark 3 record")
    bench.line("figure fault_record_cycles 3 1 5000")
    bench.line(f"retire_rate others_retire_rate 1 {window} 1")

    # NO PAUSE DURING THE KILL
    bench.line(f"bind_wait kill_bind_wait 1 2 {window}")
    bench.line(f"retire_gap kill_retire_gap 1 2 {window}")
    bench.line("retire_trace 1 1000 2000 100")
    victim.clear_fault()

    # OTHERS FINISH
    for ctx, job, _ in runs:
        ctx.wait_record(job.record, timeout=200000)
    bench.compare([(output, limb) for _, _, output in runs])

    # EVERY PAGE BACK
    whole = others[0]
    whole.begin(0xCF0, params, peak=pages, param_addr=param_addr)
    whole.add(cmd.load(0, victim_in, logn))
    whole.add(cmd.store(0, marker, logn))
    job = whole.end()
    whole.doorbell()
    whole.wait_record(job.record, timeout=20000)
    bench.compare([(marker, limb)])
    bench.read(b.ERRLOG_STATUS, 1, 0x3F)
    bench.save()
    peaks = sorted({job.peak for _, job, _ in runs})
    print(f"victim peak {victim_job.peak} pages, {len(runs)} jobs on {len(others)} contexts with "
          f"peaks {peaks}, {pages - victim_job.peak} pages left for them")


# UNCORRECTABLE TWIDDLE WORD IN A SHARED SLOT
# Contexts 0 and 1 use one prime and one table. The key master is slowed so that both transforms
# are bound to the slot before its fill completes, and two bits of one word are flipped as the slot
# turns ready. With reissue_fails the refill is flipped as well.
def twiddle_uncorr_case(outdir, seed, reissue_fails):
    lanes, pages, degree, logn = 16, 2048, 1024, 10
    limb = 4 * degree
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    bench.start()
    bench.line("latency data 20 20")
    bench.line("latency key 600 700")

    q = m.ntt_primes(31, degree)[0]
    prime = bench.prime(q, m.primitive_root_2n(q, degree), degree)
    params = cmd.ParamSet(logn, [prime])
    table = (prime.tw_fwd, prime.tw_fwd + b.BEAT_BYTES * b.table_beats(degree, lanes))
    bursts = fill_bursts(prime.tw_fwd, b.table_beats(degree, lanes))
    inputs = bench.put_limbs(bench.random_limbs(2, degree, q))
    outputs = bench.buffer(4 * limb, output=True)
    contexts = [bench.context(0), bench.context(1)]
    code = cmd.FAULT["TWIDDLE"] if reissue_fails else None

    def transform(ctx, number, slot, code=None):
        ctx.begin(number, params)
        ctx.add(cmd.load(0, inputs + ctx.index * limb, logn))
        ctx.add(cmd.uop("NTT_FWD", dst=1, src0=0, logn=logn))
        ctx.add(cmd.store(1, outputs + (2 * slot + ctx.index) * limb, logn))
        return ctx.end(expect_code=code)

    # BOTH TRANSFORMS ON THE FLIPPED SLOT
    # Each transform fails once and is reissued, and the table is fetched again. A context faults
    # only when its reissue fails too.
    jobs = [transform(ctx, 0xD00 + ctx.index, 0, code) for ctx in contexts]
    bench.line(f"watch key {table[0]:x} {table[1]:x}")
    bench.line(f"twiddle_flip 1 {2 if reissue_fails else 1}")
    for ctx in contexts:
        ctx.doorbell()
    for ctx, job in zip(contexts, jobs):
        expected = ctx.fault_record(code, job) if reissue_fails else job.record
        ctx.wait_record(expected, timeout=40000)
    bench.line("twiddle_check 2")
    bench.line(f"watch_count {2 * bursts}")
    if reissue_fails:
        for ctx in contexts:
            bench.read(ctx.reg("CTX_STATUS"), b.STATE["FAULTED"] | code << 8, 0x1FFF07)
            ctx.clear_fault()
        bench.read(b.ERRLOG_STATUS, 2, 0x3F)
    else:
        bench.compare([(outputs, 2 * limb)])
        for ctx in contexts:
            bench.read(ctx.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF07)
        bench.read(b.ERRLOG_STATUS, 0, 0x3F)

    # BOTH CONTEXTS AGAIN
    jobs = [transform(ctx, 0xD10 + ctx.index, 1) for ctx in contexts]
    for ctx in contexts:
        ctx.doorbell()
    for ctx, job in zip(contexts, jobs):
        ctx.wait_record(job.record, timeout=40000)
    bench.compare([(outputs + 2 * limb, 2 * limb)])
    bench.save()
    print(f"table of {b.table_beats(degree, lanes)} beats in {bursts} bursts")


def mul_rate_case(outdir, lanes, pages, degree, products, limit, seed):
    """Element-wise products of two resident limbs: one checked, then single and back-to-back runs."""
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    bench.start()
    bench.line("latency data 200 200")
    logn = degree.bit_length() - 1
    limb = 4 * degree

    q = m.ntt_primes(31, degree)[0]
    params = cmd.ParamSet(logn, [bench.prime(q, m.primitive_root_2n(q, degree), degree)])
    inputs = bench.random_limbs(2, degree, q)
    inputs_addr = bench.put_limbs(inputs)
    out = bench.buffer(limb, output=True)
    ctx = bench.context(0)

    # RESULT
    # The checked job runs first, so the measured jobs find the block past its start-up after reset.
    ctx.begin(0xD0, params)
    ctx.add(cmd.load(0, inputs_addr, logn, cnt=1, stride=limb))
    ctx.add(cmd.uop("MUL", dst=2, src0=0, src1=1, logn=logn))
    ctx.add(cmd.store(2, out, logn))
    result = ctx.end()
    ctx.doorbell()
    ctx.wait_record(result.record, timeout=100000)
    bench.compare([(out, limb)])
    if not (bench.data.read_words(out, degree) == m.mont_mul(inputs[0], inputs[1], q)).all():
        raise ValueError("model product differs from the reference")

    # MEASUREMENTS
    # Each job loads both limbs and waits until they are resident, then rings for its products and
    # JOB_END. Every product writes its own handle, so none waits for another. No read of the input
    # limbs may fall between the second doorbell and the record.
    def measured_job(number, count, figure):
        ctx.begin(number, params)
        ctx.add(cmd.load(0, inputs_addr, logn, cnt=1, stride=limb))
        ctx.doorbell()
        bench.line("idle data 200 100000")
        bench.line(f"guard {inputs_addr:x} {inputs_addr + 2 * limb:x}")
        for k in range(count):
            ctx.add(cmd.uop("MUL", dst=2 + k, src0=0, src1=1, logn=logn))
        job = ctx.end()
        ctx.doorbell()
        ctx.wait_record(job.record, timeout=100000)
        bench.line("guard_check 0")
        bench.line(f"measure {figure}")
        return job

    measured_job(0xD1, 0, 0)
    measured_job(0xD2, 1, 1)
    run = measured_job(0xD3, products, 2)
    bench.line(f"figure mul_{degree}_latency 1 0 0")
    bench.line(f"rate mul_{degree} 2 0 {products} {limit}")
    bench.save()
    print(f"peak {result.peak} pages for the checked job, {run.peak} for the run of {products}")
