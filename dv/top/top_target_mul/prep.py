import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import lmfmodel as m  # noqa: E402
from lmfmodel import bench as b  # noqa: E402
from lmfmodel import command as cmd  # noqa: E402

LANES = 256
PAGES = 256
DEGREE = 65536
LOGN = 16
LIMB = 4 * DEGREE
LIMIT = 284

bench = b.Bench(sys.argv[1], LANES, PAGES, seed=17)
bench.start()
bench.line("latency data 200 200")

q = m.ntt_primes(31, DEGREE)[0]
params = cmd.ParamSet(LOGN, [bench.prime(q, m.primitive_root_2n(q, DEGREE), DEGREE)])
inputs = bench.random_limbs(2, DEGREE, q)
inputs_addr = bench.put_limbs(inputs)
out = bench.buffer(LIMB, output=True)
ctx = bench.context(0)


def measured_job(number, products, figure):
    """Load both limbs, wait until they are resident, then ring for the products and JOB_END."""
    ctx.begin(number, params)
    ctx.add(cmd.load(0, inputs_addr, LOGN, cnt=1, stride=LIMB))
    ctx.doorbell()
    bench.line("idle data 200 100000")
    bench.line(f"guard {inputs_addr:x} {inputs_addr + 2 * LIMB:x}")
    for _ in range(products):
        ctx.add(cmd.uop("MUL", dst=2, src0=0, src1=1, logn=LOGN))
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=100000)
    bench.line("guard_check 0")
    bench.line(f"measure {figure}")


# RESULT
# The checked job runs first, so the measured jobs find the block past its start-up after reset.
ctx.begin(0xD0, params)
ctx.add(cmd.load(0, inputs_addr, LOGN, cnt=1, stride=LIMB))
ctx.add(cmd.uop("MUL", dst=2, src0=0, src1=1, logn=LOGN))
ctx.add(cmd.store(2, out, LOGN))
result = ctx.end()
ctx.doorbell()
ctx.wait_record(result.record, timeout=100000)
bench.compare([(out, LIMB)])
if not (bench.data.read_words(out, DEGREE) == m.mont_mul(inputs[0], inputs[1], q)).all():
    sys.exit("model product differs from the reference")

# MEASUREMENT
# The figure is the doorbell-to-record time of the job with the product minus that of the same job
# without it, so the descriptor fetch, expansion, JOB_END and the record write cancel out. No read of
# the input limbs may fall between the second doorbell and the record.
measured_job(0xD1, 0, 0)
measured_job(0xD2, 1, 1)
bench.line(f"figure mul_65536 1 0 {LIMIT}")
print(f"peak {result.peak} pages")
bench.save()
