import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))

import lmfmodel as m  # noqa: E402
from lmfmodel import bench as b  # noqa: E402
from lmfmodel import command as cmd  # noqa: E402

LANES = 16
PAGES = 2048
DEGREE = 1024
LOGN = 10
LIMB = 4 * DEGREE
FAULT_PARAM = cmd.FAULT["PARAM"]
SOURCE_CMD = 2

# Each sequence faults on its second entry when it is expanded, because prime index 5 does not exist.
# The run before it is one limb long in SEQ 12 and two limbs long in SEQ 13 and 14.
MICROCODE = """
sequence PACK 12
  KEY_LOAD  dst=h0  limbs=1  addr=a0  pidx=imm0
  ADD       dst=h1  src0=h0  src1=h0  limbs=1  pidx=imm0+5
end
sequence PACK 13
  KEY_LOAD  dst=h0  limbs=2  addr=a0  pidx=imm0
  ADD       dst=h1  src0=h0  src1=h0  limbs=2  pidx=imm0+5
end
sequence PACK 14
  LOAD      dst=h0  limbs=2  addr=a0  pidx=imm0
  ADD       dst=h1  src0=h0  src1=h0  limbs=2  pidx=imm0+5
end
"""

seqasm, _ = cmd.load_seqasm()
image = seqasm.assemble(seqasm.parse(MICROCODE, "prep.py"))

bench = b.Bench(sys.argv[1], LANES, PAGES, seed=14)
bench.expander = cmd.Expander(image, LANES)
bench.start()
with open(os.path.join(bench.outdir, "microcode.txt"), "w") as handle:
    for index, value in sorted(image.items()):
        handle.write(f"{b.SEQ_WINDOW + 4 * index:04x} {value:08x}\n")
bench.line("seqstore microcode.txt")
bench.line("latency data 4 40")
bench.line("latency key 4 40")

q = m.ntt_primes(31, DEGREE)[0]
params = cmd.ParamSet(LOGN, [bench.prime(q, m.primitive_root_2n(q, DEGREE), DEGREE)])
param_addr = bench.param_block(params)
x_addr = bench.put_limbs(bench.random_limbs(2, DEGREE, q))
key_addr = bench.put_limbs(bench.random_limbs(2, DEGREE, q), key=True)
ctx = bench.context(0)

# FAULT ON THE ENTRY AFTER A RUN
for number, seq in ((0xC1, 12), (0xC2, 13), (0xC3, 14)):
    address = key_addr if seq < 14 else x_addr
    bench.note(f"fault after the run of SEQ {seq}")
    ctx.begin(number, params, param_addr=param_addr)
    ctx.add(cmd.load(4, x_addr, LOGN, cnt=1, stride=LIMB))
    ctx.add(cmd.procedure(0x1B, seq, (8, 10), addr0=address, stride0=LIMB))
    ctx.add(cmd.store(4, b.OUTPUT_AREA, LOGN))
    job = ctx.end(expect_code=FAULT_PARAM)
    ctx.doorbell()
    ctx.wait_record(ctx.fault_record(FAULT_PARAM, job), timeout=20000)
    bench.read(ctx.reg("CTX_STATUS"), b.STATE["FAULTED"] | FAULT_PARAM << 8, 0xFF07)
    bench.read(b.ERRLOG_ENTRY, 1 << 31 | FAULT_PARAM << 16 | SOURCE_CMD, 0xC0FF0F0F)
    bench.read(b.ERRLOG_INFO, job.fault_info)
    bench.write(b.ERRLOG_POP, 1)
    bench.write(b.IRQ_STATUS, 1 << 16)
    ctx.clear_fault()
    bench.read(ctx.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF07)

# A GOOD JOB AFTER THE FAULTS
ctx.begin(0xCF, params, param_addr=param_addr)
ctx.add(cmd.load(4, x_addr, LOGN, cnt=1, stride=LIMB))
ctx.add(cmd.store(4, b.OUTPUT_AREA, LOGN, cnt=1, stride=LIMB))
job = ctx.end()
ctx.doorbell()
ctx.wait_record(job.record)
bench.compare([(b.OUTPUT_AREA, 2 * LIMB)])
bench.save()
