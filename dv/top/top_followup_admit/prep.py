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
NO_RECORD = 0x10000

bench = b.Bench(sys.argv[1], LANES, PAGES, seed=43)
bench.start()
bench.line("latency data 8 160")
bench.line("pressure data 70 60 70 60 60")
bench.line("latency key 8 240")
bench.line("pressure key 0 0 60 50 0")

q = m.ntt_primes(31, DEGREE)[0]
params = cmd.ParamSet(LOGN, [bench.prime(q, m.primitive_root_2n(q, DEGREE), DEGREE)])
inputs = bench.put_limbs(bench.random_limbs(3, DEGREE, q))
out = bench.buffer(4 * LIMB, output=True)
first = bench.context(0)
second = bench.context(1)

# LONG JOB AND ITS FOLLOW-UP
# Both jobs of context 0 are rung together, so the follow-up JOB_BEGIN is on chip while the first
# job runs its twelve transforms.
first.begin(0x500, params)
first.add(cmd.load(0, inputs, LOGN))
for _ in range(6):
    first.add(cmd.uop("NTT_FWD", dst=1, src0=0, logn=LOGN))
    first.add(cmd.uop("NTT_INV", dst=0, src0=1, logn=LOGN))
first.add(cmd.store(0, out, LOGN))
long_job = first.end()
first.begin(0x501, params)
first.add(cmd.load(0, inputs + LIMB, LOGN))
first.add(cmd.store(0, out + LIMB, LOGN))
follow_job = first.end()
first.doorbell()
bench.poll(first.reg("CTX_STATUS"), 0x7, b.STATE["RUN"])
bench.wait(200)

# OTHER CONTEXT ADMITTED MEANWHILE
second.begin(0x510, params)
second.add(cmd.load(0, inputs + 2 * LIMB, LOGN))
second.add(cmd.uop("NTT_FWD", dst=1, src0=0, logn=LOGN))
second.add(cmd.store(1, out + 2 * LIMB, LOGN))
other_job = second.end()
second.doorbell()
second.wait_record(other_job.record, timeout=20000)
bench.line("measure 0")
bench.line("figure other_context_cycles 0 -1 0")
bench.read(first.reg("CTX_STATUS"), b.STATE["RUN"], 0x7)
bench.read(first.reg("CPL_INDEX"), NO_RECORD)
bench.read(first.reg("JOB_NUMBER"), long_job.number)

# BOTH JOBS OF THE FIRST CONTEXT COMPLETE
first.wait_record(long_job.record, timeout=100000)
first.wait_record(follow_job.record, timeout=20000)
bench.read(first.reg("JOB_NUMBER"), follow_job.number)
bench.compare([(out, 3 * LIMB)])
bench.read(b.IRQ_STATUS, 3)
bench.read(b.ERRLOG_STATUS, 0)
bench.save()
print(f"long job peak {long_job.peak}, follow-up {follow_job.peak}, other context {other_job.peak}")
