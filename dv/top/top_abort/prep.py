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
FAULT_ABORT = cmd.FAULT["ABORT"]

bench = b.Bench(sys.argv[1], LANES, PAGES, seed=9)
bench.start()

q = m.ntt_primes(31, DEGREE)[0]
params = cmd.ParamSet(LOGN, [bench.prime(q, m.primitive_root_2n(q, DEGREE), DEGREE)])
x_addr = bench.put_limbs(bench.random_limbs(8, DEGREE, q))
out = bench.buffer(40 * LIMB, output=True)
ctx = bench.context(0)

# SLOW WRITE CHANNEL
# Write responses trickle back after 300 to 700 cycles, so many store bursts are open at the abort.
bench.line("latency data 300 700")
bench.line("pressure data 90 40 100 100 10")

ctx.begin(0xAB, params)
ctx.add(cmd.load(0, x_addr, LOGN, cnt=7, stride=LIMB))
for copy in range(4):
    ctx.add(cmd.store(0, out + 8 * copy * LIMB, LOGN, cnt=7, stride=LIMB))
job = ctx.end(expect_code=FAULT_ABORT)

bench.line(f"record_guard {ctx.cpl_base:x} {ctx.cpl_base + (b.BEAT_BYTES << ctx.cpl_log):x}")
bench.line(f"guard {out:x} {out + 32 * LIMB:x}")
ctx.doorbell()
bench.line("wait_writes 12 200000")
bench.write(ctx.reg("ABORT"), 1)
bench.read(ctx.reg("CTX_STATUS"), FAULT_ABORT << 8, 0xFF00)
ctx.wait_record(ctx.fault_record(FAULT_ABORT, job), timeout=100000)

# Nothing of the dead job may reach memory after its record.
bench.wait(3000)
bench.line("guard_check 0")
bench.read(ctx.reg("CTX_STATUS"), b.STATE["FAULTED"] | FAULT_ABORT << 8, 0xFF07)
bench.read(b.IRQ_STATUS, 1 << 16)
bench.read(b.ERRLOG_ENTRY, 1 << 31 | FAULT_ABORT << 16, 0xC0FF0F00)
bench.write(ctx.reg("ABORT"), 1)
bench.read(b.ERRLOG_STATUS, 1, 0x8000003F)
bench.write(b.IRQ_STATUS, 1 << 16)
ctx.clear_fault()
bench.read(ctx.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF07)

# The context works again after the clear.
bench.line("latency data 4 60")
bench.line("pressure data 100 100 100 100 100")
bench.line("record_guard 0 0")
ctx.begin(0xAC, params)
ctx.add(cmd.load(0, x_addr, LOGN, cnt=1, stride=LIMB))
ctx.add(cmd.store(0, out + 32 * LIMB, LOGN, cnt=1, stride=LIMB))
job = ctx.end()
ctx.doorbell()
ctx.wait_record(job.record)
bench.compare([(out + 32 * LIMB, 2 * LIMB)])
bench.read(b.IRQ_STATUS, 1)
bench.save()
