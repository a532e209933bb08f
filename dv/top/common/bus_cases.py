import lmfmodel as m
from lmfmodel import bench as b
from lmfmodel import command as cmd

PAGE_BYTES = 4096


# CHUNKS ACROSS 4 KB
# Every limb sits 64 k bytes past a 4 KB boundary, so the chunk that reaches the boundary is sent
# as two bursts on one ID. Each job moves one limb that way in each of its three transfers: a LOAD
# from such an address, a STORE to one and a KEY_LOAD from one.
def burst_cross_case(outdir, offsets, seed):
    lanes, pages, degree, logn = 16, 256, 1024, 10
    limb = 4 * degree
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    bench.start()
    bench.line("latency data 8 160")
    bench.line("pressure data 70 60 70 60 60")
    bench.line("latency key 8 240")
    bench.line("pressure key 0 0 60 50 0")

    q = m.ntt_primes(31, degree)[0]
    params = cmd.ParamSet(logn, [bench.prime(q, m.primitive_root_2n(q, degree), degree)])
    ctx = bench.context(0)
    regions = []

    for number, k in enumerate(offsets):
        shift = 64 * k
        load_from = bench.buffer(limb + PAGE_BYTES) + shift
        bench.put_limbs(bench.random_limbs(1, degree, q), address=load_from)
        plain_from = bench.put_limbs(bench.random_limbs(1, degree, q))
        key_from = bench.key_buffer(limb + PAGE_BYTES) + shift
        bench.put_limbs(bench.random_limbs(1, degree, q), address=key_from, key=True)
        load_to = bench.buffer(limb, output=True)
        store_to = bench.buffer(limb + PAGE_BYTES, output=True) + shift
        key_to = bench.buffer(limb, output=True)

        # THREE CROSSING TRANSFERS
        ctx.begin(0xE00 + number, params)
        ctx.add(cmd.load(0, load_from, logn))
        ctx.add(cmd.store(0, load_to, logn))
        ctx.add(cmd.load(1, plain_from, logn))
        ctx.add(cmd.store(1, store_to, logn))
        ctx.add(cmd.uop("KEY_LOAD", dst=2, logn=logn, addr=key_from))
        ctx.add(cmd.store(2, key_to, logn))
        job = ctx.end()
        ctx.doorbell()
        ctx.wait_record(job.record, timeout=40000)
        for address in (load_to, store_to, key_to):
            regions.append((address, limb))
        bench.compare(regions[-3:])

    # NOTHING LEFT OPEN
    bench.read(ctx.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF0F)
    bench.read(b.ERRLOG_STATUS, 0)
    bench.line("idle data 16 4000")
    bench.line("idle key 16 4000")
    bench.read(b.STATUS, b.STATUS_INIT_DONE | b.STATUS_IDLE)
    bench.save()
    print(f"{len(offsets)} jobs, offsets {[64 * k for k in offsets]} bytes past 4 KB")


# ERROR RESPONSE ON A SHARED TWIDDLE FILL
# Contexts 0 and 1 transform with one prime and one table of 21 beats, so the fill takes two
# bursts. The key master is slowed so that both transforms are bound to the slot before the fill's
# first burst is answered, and that burst alone is answered SLVERR. Both contexts fault with
# TWIDDLE, and the error is the streamer's.
TWIDDLE_CONTEXTS = (0, 1)
SOURCE_STREAMER = 7
SOURCES = 13


def twiddle_slverr_case(outdir, seed):
    lanes, pages, degree, logn = 16, 256, 2048, 11
    limb = 4 * degree
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    bench.start()
    bench.line("latency data 20 20")
    bench.line("latency key 600 700")

    q = m.ntt_primes(31, degree)[0]
    prime = bench.prime(q, m.primitive_root_2n(q, degree), degree)
    params = cmd.ParamSet(logn, [prime])
    inputs = bench.put_limbs(bench.random_limbs(2, degree, q))
    outputs = bench.buffer(4 * limb, output=True)
    contexts = [bench.context(c) for c in TWIDDLE_CONTEXTS]
    code = cmd.FAULT["TWIDDLE"]

    def transform(ctx, number, slot, expect=None):
        ctx.begin(number, params)
        ctx.add(cmd.load(0, inputs + ctx.index * limb, logn))
        ctx.add(cmd.uop("NTT_FWD", dst=1, src0=0, logn=logn))
        ctx.add(cmd.store(1, outputs + (2 * slot + ctx.index) * limb, logn))
        return ctx.end(expect_code=expect)

    # FIRST BURST ANSWERED SLVERR
    # The table starts on a 4 KB boundary, so its first burst holds beat 0 and its second does not.
    first_burst = (prime.tw_fwd, prime.tw_fwd + b.BEAT_BYTES - 1)
    bench.line(f"error key 0 {first_burst[0]:x} {first_burst[1]:x} 2")
    jobs = [transform(ctx, 0xE20 + ctx.index, 0, code) for ctx in contexts]
    for ctx in contexts:
        ctx.doorbell()
    for ctx, job in zip(contexts, jobs):
        ctx.wait_record(ctx.fault_record(code, job), timeout=40000)
    bench.line("noerror key")

    # LOG AND COUNTERS
    # Each context fault adds one entry naming the streamer, in either order of the contexts, and
    # the one error response is counted once, under the streamer alone.
    bench.read(b.ERRLOG_STATUS, 2, 0x8000003F)
    for _ in contexts:
        bench.read(b.ERRLOG_ENTRY, 1 << 31 | code << 16 | SOURCE_STREAMER, 0xC0FF000F)
        bench.write(b.ERRLOG_POP, 1)
    bench.read(b.ERRLOG_STATUS, 0, 0x8000003F)
    for source in range(SOURCES):
        bench.read(b.FAULT_COUNT + 4 * source, 1 if source == SOURCE_STREAMER else 0)
    for ctx in contexts:
        bench.read(ctx.reg("CTX_STATUS"), b.STATE["FAULTED"] | code << 8, 0x1FFF07)
        ctx.clear_fault()

    # BOTH CONTEXTS AGAIN
    jobs = [transform(ctx, 0xE30 + ctx.index, 1) for ctx in contexts]
    for ctx in contexts:
        ctx.doorbell()
    for ctx, job in zip(contexts, jobs):
        ctx.wait_record(job.record, timeout=40000)
    bench.compare([(outputs + 2 * limb, 2 * limb)])
    bench.read(b.ERRLOG_STATUS, 0, 0x3F)
    bench.save()



# ERROR COUNTS PER BURST
# One limb of N = 1,024 at 16 lanes is four 1 KB bursts. The second and fourth are answered
# SLVERR, so the one failing LOAD or KEY_LOAD faults its context once and its master's counter
# counts two.
SOURCE_DATA_DMA = 6
COUNT_FAULT = {"data": "DATA_BUS", "key": "KEY_BUS"}
COUNT_SOURCE = {"data": SOURCE_DATA_DMA, "key": SOURCE_STREAMER}
BURST_BYTES = 1024


def count_slverr_case(outdir, master, seed):
    lanes, pages, degree, logn = 16, 256, 1024, 10
    limb = 4 * degree
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    bench.start()
    bench.line("latency data 20 24")
    bench.line("latency key 20 24")

    q = m.ntt_primes(31, degree)[0]
    params = cmd.ParamSet(logn, [bench.prime(q, m.primitive_root_2n(q, degree), degree)])
    source = bench.put_limbs(bench.random_limbs(1, degree, q), key=master == "key")
    output = bench.buffer(limb, output=True)
    ctx = bench.context(0)
    code = cmd.FAULT[COUNT_FAULT[master]]
    counter = COUNT_SOURCE[master]

    def job(number, expect=None):
        ctx.begin(number, params)
        if master == "data":
            ctx.add(cmd.load(0, source, logn))
        else:
            ctx.add(cmd.uop("KEY_LOAD", dst=0, logn=logn, addr=source))
        ctx.add(cmd.store(0, output, logn))
        return ctx.end(expect_code=expect)

    # TWO BURSTS ANSWERED SLVERR
    for slot, burst in enumerate((1, 3)):
        first = source + burst * BURST_BYTES
        rw = " 2" if master == "data" else ""
        bench.line(f"error {master} {slot} {first:x} {first + BURST_BYTES - 1:x} 2{rw}")
    record = ctx.record_address()
    bench.line(f"drain {record:x} {record + b.BEAT_BYTES:x}")
    bench.line(f"drain_range {source:x} {source + limb:x}")
    bench.line(f"drain_range {output:x} {output + limb:x}")
    failed = job(0x600, code)
    ctx.doorbell()
    ctx.wait_record(ctx.fault_record(code, failed), timeout=40000)
    bench.line("drain_check")
    bench.line(f"noerror {master}")

    # ONE FAULT, TWO COUNTS
    bench.read(ctx.reg("CTX_STATUS"), b.STATE["FAULTED"] | code << 8, 0x1FFF07)
    bench.read(b.ERRLOG_STATUS, 1, 0x8000003F)
    bench.read(b.ERRLOG_ENTRY, 1 << 31 | code << 16 | ctx.index << 8 | counter, 0xC0FF0F0F)
    for index in range(SOURCES):
        bench.read(b.FAULT_COUNT + 4 * index, 2 if index == counter else 0)
    bench.write(b.ERRLOG_POP, 1)
    ctx.clear_fault()

    # SAME JOB WITHOUT ERRORS
    # The counters keep their counts across the clear, and the job's result is stored.
    done = job(0x601)
    ctx.doorbell()
    ctx.wait_record(done.record, timeout=40000)
    bench.compare([(output, limb)])
    bench.read(b.ERRLOG_STATUS, 0, 0x8000003F)
    for index in range(SOURCES):
        bench.read(b.FAULT_COUNT + 4 * index, 2 if index == counter else 0)
    bench.save()
    print(f"{master}: bursts 2 and 4 of {limb // BURST_BYTES} answered SLVERR, "
          f"FAULT_COUNT[{counter}] = 2 expected")


# ERROR ON A HELD READ OF AN ABORTED LOAD
# Memory holds the second burst of a one-limb LOAD and answers it SLVERR after the abort. The
# burst is counted once on the data DMA, and the context gets its ABORT record only.
HELD_CYCLES = 3000


def count_held_abort_case(outdir, seed):
    lanes, pages, degree, logn = 16, 256, 1024, 10
    limb = 4 * degree
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    bench.start()
    bench.line("latency data 20 24")

    q = m.ntt_primes(31, degree)[0]
    params = cmd.ParamSet(logn, [bench.prime(q, m.primitive_root_2n(q, degree), degree)])
    source = bench.put_limbs(bench.random_limbs(1, degree, q))
    output = bench.buffer(limb, output=True)
    ctx = bench.context(0)
    code = cmd.FAULT["ABORT"]

    def job(number, expect=None):
        ctx.begin(number, params)
        ctx.add(cmd.load(0, source, logn))
        ctx.add(cmd.store(0, output, logn))
        return ctx.end(expect_code=expect)

    # ABORT WHILE THE BURST IS HELD
    held = source + BURST_BYTES
    bench.line(f"hold 0 {held:x} {held + BURST_BYTES - 1:x} {HELD_CYCLES}")
    bench.line(f"error data 0 {held:x} {held + BURST_BYTES - 1:x} 2 2")
    bench.line(f"watch read {held:x} {held + BURST_BYTES:x}")
    record = ctx.record_address()
    bench.line(f"drain {record:x} {record + b.BEAT_BYTES:x}")
    bench.line(f"drain_range {source:x} {source + limb:x}")
    bench.line(f"drain_range {output:x} {output + limb:x}")
    aborted = job(0x610, code)
    ctx.doorbell()
    bench.line("mark 0 watch 20000")
    bench.wait(50)
    bench.line("drain_open 1")
    bench.write(ctx.reg("ABORT"), 1)
    ctx.wait_record(ctx.fault_record(code, aborted), timeout=4 * HELD_CYCLES)
    bench.line("drain_check")
    bench.line("noerror data")
    bench.line(f"hold 0 {held:x} {held + BURST_BYTES - 1:x} -1")

    # ONE RECORD, ONE COUNT
    # The abort is the first log entry. Whether the dead burst's error adds an entry of its own
    # is left open, so the log is read no further.
    bench.wait(500)
    bench.read(ctx.reg("CTX_STATUS"), b.STATE["FAULTED"] | code << 8, 0x1FFF07)
    bench.read(ctx.reg("CPL_INDEX"), ctx.phase << 16 | ctx.cpl_slot, 0x1FFFF)
    bench.read(b.ERRLOG_ENTRY, 1 << 31 | code << 16 | ctx.index << 8, 0xC0FF0F0F)
    for index in range(SOURCES):
        bench.read(b.FAULT_COUNT + 4 * index, 1 if index == SOURCE_DATA_DMA else 0)
    ctx.clear_fault()

    # NEXT JOB
    done = job(0x611)
    ctx.doorbell()
    ctx.wait_record(done.record, timeout=40000)
    bench.compare([(output, limb)])
    bench.read(b.FAULT_COUNT + 4 * SOURCE_DATA_DMA, 1)
    bench.save()
    print(f"held burst answered SLVERR after {HELD_CYCLES} cycles, aborted before it")
