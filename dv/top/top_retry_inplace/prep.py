import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import lmfmodel as m  # noqa: E402
from lmfmodel import bench as b  # noqa: E402
from lmfmodel import command as cmd  # noqa: E402

LANES = 16
PAGES = 256
DEGREE = 1024
LOGN = 10
LIMB = 4 * DEGREE
NTT_COUNT = b.FAULT_COUNT + 4 * 9
MAU_COUNT = b.FAULT_COUNT + 4 * 8

bench = b.Bench(sys.argv[1], LANES, PAGES, seed=21)
bench.start()
bench.line("latency data 8 160")
bench.line("pressure data 70 60 70 60 60")
bench.line("latency key 8 240")
bench.line("pressure key 0 0 60 50 0")

q = m.ntt_primes(31, DEGREE)[0]
params = cmd.ParamSet(LOGN, [bench.prime(q, m.primitive_root_2n(q, DEGREE), DEGREE)])
inputs = bench.put_limbs(bench.random_limbs(6, DEGREE, q))
out = bench.buffer(16 * LIMB, output=True)
ctx = bench.context(0)


def forced_job(number, unit, op, dst, body, regions, flip=False):
    """One job whose chosen operation fails its first completion and must pass on the reissue."""
    ctx.begin(number, params)
    ctx.add(cmd.load(0, inputs, LOGN, cnt=5, stride=LIMB))
    for descriptor in body:
        ctx.add(descriptor)
    job = ctx.end()
    bench.line(f"residue {unit} 0 {cmd.OP[op]:x} {dst:x} {0 if flip else 1}")
    if flip:
        bench.line(f"flip {unit}")
    ctx.doorbell()
    ctx.wait_record(job.record)
    bench.line("residue_check 1 1")
    if flip:
        bench.line("flip_check")
    bench.compare(regions)


# IN-PLACE NTT
# h0 = NTT(h0) fails once while the younger h0 = h1 * h2 is already dispatched behind it. The store
# between them must see the transform, and the last store the product.
bench.note("in-place NTT with a younger writer of its source")
forced_job(0x31, "ntt", "NTT_FWD", 0, [
    cmd.uop("NTT_FWD", dst=0, src0=0, logn=LOGN),
    cmd.store(0, out, LOGN),
    cmd.uop("MUL", dst=0, src0=1, src1=2, logn=LOGN),
    cmd.store(0, out + LIMB, LOGN),
], [(out, 2 * LIMB)])
bench.read(NTT_COUNT, 1)

# OUT-OF-PLACE NTT, SOURCE REWRITTEN
# y = NTT(x) with x = a * b right behind it, so the reissue must still read the old x.
bench.note("NTT whose source is rewritten by a younger operation")
forced_job(0x32, "ntt", "NTT_FWD", 8, [
    cmd.uop("NTT_FWD", dst=8, src0=3, logn=LOGN),
    cmd.uop("MUL", dst=3, src0=4, src1=5, logn=LOGN),
    cmd.store(8, out + 2 * LIMB, LOGN),
    cmd.store(3, out + 3 * LIMB, LOGN),
], [(out + 2 * LIMB, 2 * LIMB)])
bench.read(NTT_COUNT, 2)

# IN-PLACE MULTIPLY-ACCUMULATE
# h3 = h3 + h1 * h2, then the younger h1 = h2 + h2 overwrites one of its sources.
bench.note("in-place MAC with a younger writer of its source")
forced_job(0x33, "mau", "MAC", 3, [
    cmd.uop("MAC", dst=3, src0=1, src1=2, src2=3, logn=LOGN),
    cmd.uop("ADD", dst=1, src0=2, src1=2, logn=LOGN),
    cmd.store(3, out + 4 * LIMB, LOGN),
    cmd.store(1, out + 5 * LIMB, LOGN),
], [(out + 4 * LIMB, 2 * LIMB)])
bench.read(MAU_COUNT, 1)

# WRITE-PORT CHECK
# The same in-place operations again, now failed by one flipped data bit on their first scratchpad
# write, so the write-port residue recheck reports the failure.
bench.note("in-place NTT with a flipped write")
forced_job(0x34, "ntt", "NTT_FWD", 0, [
    cmd.uop("NTT_FWD", dst=0, src0=0, logn=LOGN),
    cmd.store(0, out + 6 * LIMB, LOGN),
    cmd.uop("MUL", dst=0, src0=1, src1=2, logn=LOGN),
    cmd.store(0, out + 7 * LIMB, LOGN),
], [(out + 6 * LIMB, 2 * LIMB)], flip=True)
bench.read(NTT_COUNT, 3)

bench.note("in-place MAC with a flipped write")
forced_job(0x35, "mau", "MAC", 3, [
    cmd.uop("MAC", dst=3, src0=1, src1=2, src2=3, logn=LOGN),
    cmd.uop("ADD", dst=1, src0=2, src1=2, logn=LOGN),
    cmd.store(3, out + 8 * LIMB, LOGN),
    cmd.store(1, out + 9 * LIMB, LOGN),
], [(out + 8 * LIMB, 2 * LIMB)], flip=True)
bench.read(MAU_COUNT, 2)

# A retried failure is not a context fault.
bench.read(ctx.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF07)
bench.read(b.ERRLOG_STATUS, 0)
bench.read(b.IRQ_STATUS, 1)
bench.save()
