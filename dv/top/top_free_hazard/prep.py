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
LIMB_PAGES = DEGREE // (4 * LANES)

bench = b.Bench(sys.argv[1], LANES, PAGES, seed=11)
bench.start()

# Slow, bursty reads keep the loads behind the transforms and leave the free list nearly empty.
bench.line("latency data 60 400")
bench.line("pressure data 90 90 60 70 80")
bench.line("latency key 20 200")

q = m.ntt_primes(31, DEGREE)[0]
psi = m.primitive_root_2n(q, DEGREE)
params = cmd.ParamSet(LOGN, [bench.prime(q, psi, DEGREE)])
x_addr = bench.put_limbs(bench.random_limbs(2, DEGREE, q))
fill_addr = bench.put_limbs(bench.random_limbs(12, DEGREE, q))
refill_addr = bench.put_limbs(bench.random_limbs(8, DEGREE, q))
first_addr = bench.put_limbs(bench.random_limbs(1, DEGREE, q))
second_addr = bench.put_limbs(bench.random_limbs(1, DEGREE, q))
out = bench.buffer(32 * LIMB, output=True)
ctx = bench.context(0, quota=PAGES)

ctx.begin(0xF1, params)
ctx.add(cmd.load(0, x_addr, LOGN, cnt=1, stride=LIMB))

# FREE BEHIND A STALLED READER
# The NTT unit holds two transforms of h1, so the transform of h0 waits in the window when FREE h0
# arrives. The loads behind it need every page the free list has left.
ctx.add(cmd.uop("NTT_FWD", dst=10, src0=1, logn=LOGN))
ctx.add(cmd.uop("NTT_FWD", dst=11, src0=1, logn=LOGN))
ctx.add(cmd.uop("NTT_FWD", dst=12, src0=0, logn=LOGN))
ctx.add(cmd.free(0))
ctx.add(cmd.load(20, fill_addr, LOGN, cnt=7, stride=LIMB))
ctx.add(cmd.load(28, fill_addr + 8 * LIMB, LOGN, cnt=3, stride=LIMB))
ctx.add(cmd.store(12, out, LOGN))
ctx.add(cmd.store(20, out + LIMB, LOGN, cnt=7, stride=LIMB))
ctx.add(cmd.free(20, cnt=7))

# FREE BEHIND AN IN-FLIGHT WRITER
ctx.add(cmd.uop("NTT_FWD", dst=40, src0=1, logn=LOGN))
ctx.add(cmd.free(40))
ctx.add(cmd.load(41, refill_addr, LOGN, cnt=7, stride=LIMB))
ctx.add(cmd.store(41, out + 9 * LIMB, LOGN, cnt=7, stride=LIMB))
ctx.add(cmd.store(28, out + 17 * LIMB, LOGN, cnt=3, stride=LIMB))
ctx.add(cmd.store(10, out + 21 * LIMB, LOGN, cnt=1, stride=LIMB))
ctx.add(cmd.free(41, cnt=7))

# FREE BETWEEN TWO LOADS OF ONE HANDLE
ctx.add(cmd.load(50, first_addr, LOGN))
ctx.add(cmd.free(50))
ctx.add(cmd.load(50, second_addr, LOGN))
ctx.add(cmd.store(50, out + 23 * LIMB, LOGN))
job = ctx.end()
if job.peak != PAGES:
    sys.exit(f"the first job should need the whole scratchpad, not {job.peak} pages")
ctx.doorbell()
ctx.wait_record(job.record, timeout=150000)
bench.compare([(out, 24 * LIMB)])

# NO PAGE LOST
# A job whose peak is the whole scratchpad is admitted only if the first job returned every page.
ctx.begin(0xF2, params)
ctx.add(cmd.load(0, fill_addr, LOGN, cnt=7, stride=LIMB))
ctx.add(cmd.load(8, fill_addr + 4 * LIMB, LOGN, cnt=7, stride=LIMB))
ctx.add(cmd.store(15, out + 24 * LIMB, LOGN))
job = ctx.end()
if job.peak != PAGES:
    sys.exit(f"the second job should need the whole scratchpad, not {job.peak} pages")
ctx.doorbell()
ctx.wait_record(job.record, timeout=150000)
bench.compare([(out + 24 * LIMB, LIMB)])
bench.read(ctx.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF07)
bench.read(b.ERRLOG_STATUS, 0)
print(f"limb of {LIMB_PAGES} pages, both jobs at the full {PAGES} pages")
bench.save()
