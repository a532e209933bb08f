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
LONG_PEAK = 160
WAIT_PEAK = 150
NO_RECORD = 0x10000

bench = b.Bench(sys.argv[1], LANES, PAGES, seed=41)
bench.start()
bench.line("latency data 8 160")
bench.line("pressure data 70 60 70 60 60")
bench.line("latency key 8 240")
bench.line("pressure key 0 0 60 50 0")

q = m.ntt_primes(31, DEGREE)[0]
params = cmd.ParamSet(LOGN, [bench.prime(q, m.primitive_root_2n(q, DEGREE), DEGREE)])
inputs = bench.put_limbs(bench.random_limbs(5, DEGREE, q))
out = bench.buffer(8 * LIMB, output=True)
contexts = [bench.context(c, quota=100 if c == 1 else PAGES) for c in range(5)]


def short_job(ctx, number, peak, limb, expect_code=None):
    ctx.begin(number, params, peak=peak)
    ctx.add(cmd.load(0, inputs + limb * LIMB, LOGN))
    ctx.add(cmd.uop("NTT_FWD", dst=1, src0=0, logn=LOGN))
    ctx.add(cmd.store(1, out + limb * LIMB, LOGN))
    return ctx.end(expect_code=expect_code)


# LONG JOB HOLDS PAGES
# Context 0 reserves 160 pages and runs twelve transforms, so 96 pages stay free.
long_ctx = contexts[0]
long_ctx.begin(0x400, params, peak=LONG_PEAK)
long_ctx.add(cmd.load(0, inputs, LOGN))
for _ in range(6):
    long_ctx.add(cmd.uop("NTT_FWD", dst=1, src0=0, logn=LOGN))
    long_ctx.add(cmd.uop("NTT_INV", dst=0, src0=1, logn=LOGN))
long_ctx.add(cmd.store(0, out, LOGN))
long_job = long_ctx.end()
long_ctx.doorbell()
bench.poll(long_ctx.reg("CTX_STATUS"), 0x7, b.STATE["RUN"])

# WAITING JOBS
# Contexts 2 and 3 need 150 pages each and arrive in that order. Context 4 needs one limb and
# would fit at once, but it must not pass the jobs ahead of it.
jobs = {}
for c, peak in ((2, WAIT_PEAK), (3, WAIT_PEAK), (4, None)):
    jobs[c] = short_job(contexts[c], 0x400 + c, peak, c)
    contexts[c].doorbell()
    bench.poll(contexts[c].reg("CTX_STATUS"), 0x7, b.STATE["QUEUED"])
bench.wait(500)
for c in (2, 3, 4):
    bench.read(contexts[c].reg("CTX_STATUS"), b.STATE["QUEUED"], 0x7)

# OVER QUOTA
# Context 1 declares 120 pages against a quota of 100 and is rejected while the others wait.
rejected = short_job(contexts[1], 0x401, 120, 1, expect_code=cmd.FAULT["QUOTA"])
contexts[1].doorbell()

# The specification leaves open whether the descriptors skipped after the record are counted, so
# the descriptor count and ring index of this record are not checked.
words, mask = rejected.record
rejected.record = (words, [0 if w in (2, 3) else value for w, value in enumerate(mask)])
contexts[1].wait_record(rejected.record, timeout=5000)
bench.line("measure 0")
bench.line("figure quota_reject_cycles 0 -1 0")
bench.read(contexts[1].reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF07)
bench.read(b.IRQ_STATUS, 1 << 1, 1 << 1)
bench.read(long_ctx.reg("CTX_STATUS"), b.STATE["RUN"], 0x7)
for c in (2, 3, 4):
    bench.read(contexts[c].reg("CTX_STATUS"), b.STATE["QUEUED"], 0x7)

# ADMISSION IN ARRIVAL ORDER
# When context 2 has its record, context 3 is at most running and context 4 has not finished.
long_ctx.wait_record(long_job.record, timeout=100000)
contexts[2].wait_record(jobs[2].record, timeout=100000)
bench.read(contexts[3].reg("CPL_INDEX"), NO_RECORD)
bench.read(contexts[4].reg("CPL_INDEX"), NO_RECORD)
contexts[3].wait_record(jobs[3].record, timeout=100000)
contexts[4].wait_record(jobs[4].record, timeout=100000)
bench.compare([(out, 5 * LIMB)])
bench.read(b.ERRLOG_STATUS, 0)
bench.save()
print(f"long job {LONG_PEAK} pages, waiting jobs {WAIT_PEAK}, {WAIT_PEAK} and {jobs[4].peak}, "
      f"rejected job {rejected.peak} over a quota of 100")
