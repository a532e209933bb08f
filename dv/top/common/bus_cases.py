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

