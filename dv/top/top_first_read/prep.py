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
LIMIT = 300
LATENCY = 20

bench = b.Bench(sys.argv[1], LANES, PAGES, seed=6)
bench.start()

q = m.ntt_primes(31, DEGREE)[0]
params = cmd.ParamSet(LOGN, [bench.prime(q, m.primitive_root_2n(q, DEGREE), DEGREE)])
x_addr = bench.put_limbs(bench.random_limbs(8, DEGREE, q))
out_first = bench.buffer(LIMB, output=True)
out_busy = bench.buffer(16 * LIMB, output=True)
out_after = bench.buffer(LIMB, output=True)


def product_job(context, number, address):
    context.begin(number, params)
    context.add(cmd.load(0, x_addr, LOGN, cnt=1, stride=LIMB))
    context.add(cmd.uop("MUL", dst=2, src0=0, src1=1, logn=LOGN))
    context.add(cmd.store(2, address, LOGN))
    return context.end()


def timed_doorbell(context, job, address, figure):
    """Ring for a job and time its first limb read from the doorbell, with INIT_DONE set before."""
    bench.read(b.STATUS, b.STATUS_INIT_DONE, b.STATUS_INIT_DONE)
    bench.line(f"watch read {x_addr:x} {x_addr + 2 * LIMB:x}")
    context.doorbell()
    bench.line(f"mark {figure} write")
    bench.line(f"mark {figure + 1} watch 10000")
    bench.line(f"figure first_read_{figure // 2} {figure + 1} {figure} {LIMIT}")
    context.wait_record(job.record)
    bench.compare([(address, LIMB)])


# FIRST JOB AFTER RESET
# The doorbell follows the INIT_DONE poll and the context setup, a few hundred cycles after reset.
bench.note("first job after reset")
bench.line(f"latency data {LATENCY} {LATENCY}")
ctx = bench.context(0)
job = product_job(ctx, 0x61, out_first)
timed_doorbell(ctx, job, out_first, 0)

# RESET IN MID-TRAFFIC
bench.note("reset with loads and stores in flight")
bench.line("latency data 100 300")
bench.line("pressure data 80 60 80 80 50")
ctx.begin(0x62, params)
ctx.add(cmd.load(0, x_addr, LOGN, cnt=7, stride=LIMB))
ctx.add(cmd.store(0, out_busy, LOGN, cnt=7, stride=LIMB))
ctx.add(cmd.store(0, out_busy + 8 * LIMB, LOGN, cnt=7, stride=LIMB))
ctx.end()
ctx.doorbell()
bench.line("wait_writes 4 200000")
bench.line("reset 4")
bench.poll(b.STATUS, b.STATUS_INIT_DONE, b.STATUS_INIT_DONE, 20000)

# FIRST JOB AFTER THAT RESET
# The old ring slots still hold the interrupted job, so the new work goes to a second ring.
bench.note("first job after the reset in mid-traffic")
bench.line(f"latency data {LATENCY} {LATENCY}")
bench.line("pressure data 100 100 100 100 100")
ctx = bench.context(0, ring_base=b.RING_AREA + 0x8000, cpl_base=b.RECORD_AREA + 0x4000)
job = product_job(ctx, 0x63, out_after)
timed_doorbell(ctx, job, out_after, 2)
bench.save()
