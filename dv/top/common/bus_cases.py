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

