import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import lmfmodel as m  # noqa: E402
from lmfmodel import bench as b  # noqa: E402
from lmfmodel import command as cmd  # noqa: E402

LANES = 256
PAGES = 2048
DEGREE = 65536
LOGN = 16
LIMB = 4 * DEGREE
LIMIT = 4800

bench = b.Bench(sys.argv[1], LANES, PAGES, seed=16)
bench.start()

# Fixed latencies make the empty-job overhead the same in every measurement. The key latency is
# near the top of the 512 cycles that the budget allows for a cold table.
bench.line("latency data 200 200")
bench.line("latency key 400 400")

q = m.ntt_primes(31, DEGREE)[0]
psi = m.primitive_root_2n(q, DEGREE)
params = cmd.ParamSet(LOGN, [bench.prime(q, psi, DEGREE)])
x_addr = bench.put_limbs(bench.random_limbs(1, DEGREE, q))
out = bench.buffer(LIMB, output=True)
ctx = bench.context(0)


def measured_job(number, transforms, figure):
    """Load the limb, wait until it is resident, then ring for the transforms and JOB_END."""
    bench.write(b.TW_INVAL, 1)
    ctx.begin(number, params)
    ctx.add(cmd.load(0, x_addr, LOGN))
    ctx.doorbell()
    bench.line("idle data 200 100000")
    bench.line(f"guard {x_addr:x} {x_addr + LIMB:x}")
    for _ in range(transforms):
        ctx.add(cmd.uop("NTT_FWD", dst=0, src0=0, logn=LOGN))
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=100000)
    bench.line("guard_check 0")
    bench.line(f"measure {figure}")


# RESULT
# The checked job runs first, so the measured jobs find the block past its start-up after reset.
ctx.begin(0xE0, params)
ctx.add(cmd.load(0, x_addr, LOGN))
ctx.add(cmd.uop("NTT_FWD", dst=1, src0=0, logn=LOGN))
ctx.add(cmd.store(1, out, LOGN))
result = ctx.end()
ctx.doorbell()
ctx.wait_record(result.record, timeout=100000)
bench.compare([(out, LIMB)])
x = bench.data.read_words(x_addr, DEGREE)
if not (bench.data.read_words(out, DEGREE) == m.ntt(x, q, psi)).all():
    sys.exit("model transform differs from the reference")

# MEASUREMENTS
# Each figure is the doorbell-to-record time of a job minus that of a job with one transform less,
# so the descriptor fetch, expansion, JOB_END and the record write cancel out. No read of the input
# limb may fall between the second doorbell and the record.
measured_job(0xE1, 0, 0)
measured_job(0xE2, 1, 1)
measured_job(0xE3, 2, 2)
bench.line(f"figure ntt_65536_cold 1 0 {LIMIT}")
bench.line(f"figure ntt_65536_prefetched 2 1 {LIMIT}")
print(f"peak {result.peak} pages")
bench.save()
