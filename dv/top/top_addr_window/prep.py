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
FAULT_ADDR = cmd.FAULT["ADDR"]
SOURCE_CMD = 2

bench = b.Bench(sys.argv[1], LANES, PAGES, seed=5)
bench.start()
bench.line("latency data 4 40")

q = m.ntt_primes(31, DEGREE)[0]
params = cmd.ParamSet(LOGN, [bench.prime(q, m.primitive_root_2n(q, DEGREE), DEGREE)])
param_addr = bench.param_block(params)
x_addr = bench.put_limbs(bench.random_limbs(2, DEGREE, q))

# WINDOWS
# Reads cover the parameter blocks, inputs and key memory, but not a limb placed below them.
# Writes may go to 64 KB of the output area only.
secret_addr = b.RECORD_AREA + 0x8000
bench.put_limbs(bench.random_limbs(1, DEGREE, q), address=secret_addr)
read_window = cmd.Window(b.PARAM_AREA, b.KEY_BASE + b.KEY_BYTES)
outside = bench.buffer(16 * LIMB, output=True)
write_base = bench.buffer(64 << 10, output=True)
write_window = cmd.Window(write_base, write_base + (64 << 10))
ctx = bench.context(0, read_window=read_window, write_window=write_window)

cases = [
    ("STORE below the write window", cmd.store(0, write_base - LIMB, LOGN), write_base - LIMB),
    ("STORE run ending one beat past the window",
     cmd.store(0, write_window.limit - 2 * LIMB + b.BEAT_BYTES, LOGN, cnt=1, stride=LIMB),
     write_window.limit - 2 * LIMB + b.BEAT_BYTES),
    ("STORE far outside the window", cmd.store(0, outside + LIMB, LOGN, cnt=1, stride=LIMB),
     outside + LIMB),
    ("STORE with a stride that is not a multiple of 64",
     cmd.store(0, write_base, LOGN, cnt=1, stride=LIMB + 32), write_base),
    ("LOAD of a limb outside the read window", cmd.load(4, secret_addr, LOGN), secret_addr),
]
print(f"read window {read_window.base:#x} to {read_window.limit:#x}, "
      f"write window {write_window.base:#x} to {write_window.limit:#x}")

for number, (text, bad, first_byte) in enumerate(cases, start=0xA1):
    bench.note(text)
    if bad[0] == cmd.DESC_LOAD:
        bench.line(f"guard {secret_addr:x} {secret_addr + LIMB:x}")
    else:
        bench.line(f"guard {b.OUTPUT_AREA:x} {b.DATA_BASE + b.DATA_BYTES:x}")
    ctx.begin(number, params, param_addr=param_addr)
    ctx.add(cmd.load(0, x_addr, LOGN, cnt=1, stride=LIMB))
    ctx.add(bad)
    ctx.add(cmd.store(0, write_base, LOGN))
    job = ctx.end(expect_code=FAULT_ADDR)
    if job.fault_info != first_byte & 0xFFFFFFFF:
        sys.exit(f"{text}: model reports {job.fault_info:#x}, not the first byte")
    ctx.doorbell()
    ctx.wait_record(ctx.fault_record(FAULT_ADDR, job))
    bench.read(ctx.reg("CTX_STATUS"), b.STATE["FAULTED"] | FAULT_ADDR << 8, 0xFF07)
    bench.read(b.IRQ_STATUS, 1 << 16)
    bench.read(b.ERRLOG_STATUS, 1, 0x8000003F)
    bench.read(b.ERRLOG_ENTRY, 1 << 31 | FAULT_ADDR << 16 | SOURCE_CMD, 0xC0FF0F0F)
    bench.read(b.ERRLOG_INFO, first_byte & 0xFFFFFFFF)
    bench.write(b.ERRLOG_POP, 1)
    bench.read(b.ERRLOG_STATUS, 0, 0x8000003F)
    bench.write(b.IRQ_STATUS, 1 << 16)
    ctx.clear_fault()
    bench.read(ctx.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF07)
    bench.read(ctx.reg("RING_HEAD"), ctx.tail)
    bench.line("guard_check 0")
bench.read(b.FAULT_COUNT + 4 * 2, len(cases))

# A GOOD JOB AFTER THE FAULTS
bench.note("store inside the window")
ctx.begin(0xAF, params, param_addr=param_addr)
ctx.add(cmd.load(0, x_addr, LOGN, cnt=1, stride=LIMB))
ctx.add(cmd.store(0, write_window.limit - 2 * LIMB, LOGN, cnt=1, stride=LIMB))
job = ctx.end()
ctx.doorbell()
ctx.wait_record(job.record)
bench.compare([(write_window.limit - 2 * LIMB, 2 * LIMB), (write_base, LIMB)])
bench.read(b.IRQ_STATUS, 1)
bench.save()
