import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import lmfmodel as m  # noqa: E402
from lmfmodel import bench as b  # noqa: E402
from lmfmodel import command as cmd  # noqa: E402
from lmfmodel.twiddle import table_beats  # noqa: E402

LANES = 16
PAGES = 256

bench = b.Bench(sys.argv[1], LANES, PAGES, seed=2)
bench.start()
bench.line("latency data 8 80")
bench.line("latency key 40 300")
bench.line("pressure key 0 0 70 70 0")

# Both tables of every job sit at the same two addresses, with room for the longest.
table_room = b.align(table_beats(2048, LANES) * b.BEAT_BYTES, 4096)
table_addr = bench.key_buffer(2 * table_room)

q1 = m.ntt_primes(31, 1024)[0]
psi1 = m.primitive_root_2n(q1, 1024)
q2 = m.ntt_primes(30, 2048)[0]
psi2 = m.primitive_root_2n(q2, 2048)

# The third job keeps the first job's prime and degree, so its tables carry the same tag, but takes
# another root of unity: only a refetch gives the right result.
cases = [(0x71, 1024, q1, psi1), (0x72, 2048, q2, psi2), (0x73, 1024, q1, pow(psi1, 3, q1))]

ctx = bench.context(0)
for index, (number, degree, q, psi) in enumerate(cases):
    logn = degree.bit_length() - 1
    limb = 4 * degree
    prime = bench.prime(q, psi, degree, table_addr=table_addr, preload=index == 0)
    if index:
        bench.note(f"tables rewritten for q={q} N={degree}")
        bench.write_tables(prime, degree)
    params = cmd.ParamSet(logn, [prime])
    x_addr = bench.put_limbs(bench.random_limbs(2, degree, q))
    out = bench.buffer(4 * limb, output=True)
    ctx.begin(number, params)
    ctx.add(cmd.load(0, x_addr, logn, cnt=1, stride=limb))
    ctx.add(cmd.uop("NTT_FWD", dst=2, src0=0, cnt=1, logn=logn))
    ctx.add(cmd.uop("NTT_INV", dst=4, src0=2, logn=logn))
    ctx.add(cmd.uop("MUL", dst=5, src0=2, src1=3, logn=logn))
    ctx.add(cmd.uop("NTT_INV", dst=5, src0=5, logn=logn))
    ctx.add(cmd.store(2, out, logn, cnt=1, stride=limb))
    ctx.add(cmd.store(4, out + 2 * limb, logn, cnt=1, stride=limb))
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=100000)
    bench.compare([(out, 4 * limb)])

    # the transforms in the model come from the tables in key memory, checked here by definition
    x = bench.data.read_words(x_addr, 2 * degree).reshape(2, degree)
    forward = bench.data.read_words(out, degree)
    product = bench.data.read_words(out + 3 * limb, degree)
    if not (m.ntt(x[0], q, psi) == forward).all():
        sys.exit(f"job {number:#x}: forward transform differs from the definition")
    expected = m.mont_mul(m.negacyclic_mul_schoolbook(x[0], x[1], q), 1, q)
    if not (expected == product).all():
        sys.exit(f"job {number:#x}: transform product differs from the schoolbook product")

bench.read(b.ERRLOG_STATUS, 0)
bench.save()
