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
HALTED = 1 << 3

bench = b.Bench(sys.argv[1], LANES, PAGES, seed=4)
bench.start()

q = m.ntt_primes(31, DEGREE)[0]
psi = m.primitive_root_2n(q, DEGREE)
params = cmd.ParamSet(LOGN, [bench.prime(q, psi, DEGREE)])
x_addr = bench.put_limbs(bench.random_limbs(8, DEGREE, q))
out_before = bench.buffer(16 * LIMB, output=True)
out_after = bench.buffer(4 * LIMB, output=True)
out_halt = bench.buffer(18 * LIMB, output=True)


def copy_job(context, number, limbs, address, copies=1, transform=False):
    context.begin(number, params)
    context.add(cmd.load(0, x_addr, LOGN, cnt=limbs - 1, stride=LIMB))
    if transform:
        context.add(cmd.uop("NTT_FWD", dst=0, src0=0, cnt=limbs - 1, logn=LOGN))
    for copy in range(copies):
        context.add(cmd.store(0, address + copy * limbs * LIMB, LOGN, cnt=limbs - 1, stride=LIMB))
    return context.end()


# RESET IN MID-TRAFFIC
bench.note("reset with loads and stores in flight")
bench.line("latency data 100 300")
bench.line("pressure data 80 60 80 80 50")
ctx = bench.context(0)
copy_job(ctx, 0x51, 8, out_before, copies=2)
ctx.doorbell()
bench.line("wait_writes 4 200000")
bench.line(f"reset 4 {b.ID:x} 4c4d4601 ffffffff")
bench.line(f"guard {out_before:x} {out_before + 16 * LIMB:x}")

# REGISTERS AND A JOB RIGHT AFTER RESET
# The old ring slots still hold the interrupted job, so the new work goes to a second ring.
bench.read(ctx.reg("CTX_STATUS"), 0)
bench.read(ctx.reg("RING_HEAD"), 0)
bench.read(ctx.reg("RING_SIZE"), 4)
bench.read(ctx.reg("CPL_INDEX"), 0x10000)
bench.read(b.IRQ_STATUS, 0)
bench.read(b.HALT, 0)
bench.read(b.ERRLOG_STATUS, 0)
bench.line("latency data 4 40")
bench.line("pressure data 100 100 100 100 100")
ctx = bench.context(0, ring_base=b.RING_AREA + 0x8000, cpl_base=b.RECORD_AREA + 0x4000)
job = copy_job(ctx, 0x52, 2, out_after, transform=True)
ctx.doorbell()
ctx.wait_record(job.record)
bench.compare([(out_after, 2 * LIMB)])

# HALT AND IDLE
bench.note("halt with a job running and one queued")
bench.line("latency data 40 200")
bench.write(b.HALT, 1 << 5)
idle_ctx = bench.context(5)
bench.poll(idle_ctx.reg("CTX_STATUS"), HALTED, HALTED)
long_job = copy_job(ctx, 0x53, 8, out_halt, copies=2)
short_job = copy_job(ctx, 0x54, 2, out_halt + 16 * LIMB)
ctx.doorbell()
bench.wait(300)
bench.write(b.HALT, 1 << 5 | 1)
bench.poll(ctx.reg("CTX_STATUS"), HALTED, HALTED, 20000)
bench.poll(b.STATUS, b.STATUS_IDLE, b.STATUS_IDLE, 20000)
bench.line("quiet 3000")
bench.read(b.STATUS, b.STATUS_IDLE | b.STATUS_INIT_DONE)
bench.read(ctx.reg("CTX_STATUS"), HALTED, HALTED)
bench.write(b.HALT, 0)
bench.read(ctx.reg("CTX_STATUS"), 0, HALTED)
ctx.wait_record(long_job.record)
ctx.wait_record(short_job.record)
bench.compare([(out_halt, 18 * LIMB)])
bench.read(idle_ctx.reg("CTX_STATUS"), 0)
bench.line("idle data 16 4000")
bench.read(b.STATUS, b.STATUS_IDLE | b.STATUS_INIT_DONE)
bench.line("guard_check 0")
bench.save()
