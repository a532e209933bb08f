import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import lmfmodel as m  # noqa: E402
from lmfmodel import bench as b  # noqa: E402
from lmfmodel import command as cmd  # noqa: E402

LANES = 16
PAGES = 256

bench = b.Bench(sys.argv[1], LANES, PAGES, seed=31)
rng = bench.rng
bench.start()
bench.line("latency data 4 60")
bench.line("pressure data 80 80 80 80 80")
bench.line("latency key 4 80")

ctx = bench.context(0)
for number, degree in ((0x31, 1024), (0x32, 2048)):
    n = degree
    logn = n.bit_length() - 1
    limb_bytes = 4 * n
    q = m.ntt_primes(30, n)[0]
    psi = m.primitive_root_2n(q, n)
    params = cmd.ParamSet(logn, [bench.prime(q, psi, n)])
    x = bench.random_limbs(2, n, q)
    x[0, :4] = (0, 1, q - 1, 2)
    input_addr = bench.put_limbs(x)

    auto_eval = int(rng.integers(0, n)) * 2 + 1
    auto_coef = (2 * n - 1, 5)
    mono = (int(rng.integers(1, n)), n, 0)
    mono_sub = (int(rng.integers(n, 2 * n)), 2 * n - 1)
    extract = (0, n - 1, int(rng.integers(1, n - 1)))

    # HANDLES
    # h0, h1 inputs, h2 the evaluation form of h0, then one result limb per operation from h8
    ops = [("AUTO_EVAL", 2, 0, auto_eval)]
    ops += [("AUTO_COEF", 0, 1, k) for k in auto_coef]
    ops += [("MONO", 0, 0, a) for a in mono]
    ops += [("MONO_SUB", 1, 0, a) for a in mono_sub]
    ops += [("EXTRACT", 1, 0, index) for index in extract]

    # Each result is stored and freed at once, so that a 2,048-point job fits the scratchpad.
    output_addr = bench.buffer(2 * len(ops) * limb_bytes, output=True)
    ctx.begin(number, params)
    ctx.add(cmd.load(0, input_addr, logn, cnt=1, stride=limb_bytes))
    ctx.add(cmd.uop("NTT_FWD", dst=2, src0=0, logn=logn))
    for slot, (name, source, cnt, imm) in enumerate(ops):
        ctx.add(cmd.uop(name, dst=8 + 2 * slot, src0=source, cnt=cnt, imm=imm, logn=logn))
        ctx.add(cmd.store(8 + 2 * slot, output_addr + 2 * slot * limb_bytes, logn, cnt=cnt,
                          stride=limb_bytes))
        ctx.add(cmd.free(8 + 2 * slot, cnt=cnt))
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=100000)
    regions = []
    for slot, (name, source, cnt, imm) in enumerate(ops):
        regions.append((output_addr + 2 * slot * limb_bytes, (cnt + 1) * limb_bytes))
    bench.compare(regions)

    # Independent views of the same results: the evaluation-form automorphism is the transform of
    # the coefficient one, and X^a X^(2N-a) is the identity.
    result = bench.data
    eval_result = result.read_words(output_addr, n)
    if not np.array_equal(eval_result, m.ntt(m.automorph_coef(x[0], auto_eval, q), q, psi)):
        sys.exit("model evaluation-form automorphism disagrees with the coefficient form")
    print(f"N={n}: peak {job.peak} pages, {len(ops)} operations, automorphism {auto_eval}, monomials {mono} {mono_sub}")

bench.read(b.ERRLOG_STATUS, 0)
bench.save()
