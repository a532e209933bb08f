import math

import numpy as np

from lmfmodel import bench as b
from lmfmodel import ckks
from lmfmodel import command as cmd
from lmfmodel.image import BEAT_BYTES
from lmfmodel.twiddle import intt_from_table, ntt_from_table

from ckks_cases import SCRATCH, Setup

PLAIN_MODULUS = 65537
SWITCH_SEQ = 14


# BFV MODULUS SWITCHING ABOVE A SPECIAL PRIME
# The parameter block lists three primes and the ciphertext lives on primes first to first + V - 1,
# as it does when special primes come first. Sequence 14 must take f from bits [4:0] of immediate 1.
def bfv_switch_offset_case(outdir, lanes, pages, degree, first, pairs, job_number):
    setup = Setup(outdir, lanes, pages, degree, first + pairs, degree + 0x1F)
    bench, logn, limb = setup.bench, setup.params.logn, setup.limb_bytes
    used = range(first, first + pairs)
    primes = [setup.primes[i] for i in used]
    roots = [setup.roots[i] for i in used]

    def to_eval(coefficients):
        return [tuple(ntt_from_table(poly, setup.primes[i], setup.forward[i], lanes)
                      for poly in pair) for i, pair in zip(used, coefficients)]

    def to_coef(values):
        return [tuple(intt_from_table(poly, setup.primes[i], setup.inverse[i], lanes)
                      for poly in pair) for i, pair in zip(used, values)]

    # CIPHERTEXT AND KEY
    modulus = math.prod(primes)
    plain = [int(x) for x in bench.rng.integers(0, PLAIN_MODULUS, size=degree)]
    delta = modulus // PLAIN_MODULUS
    message = [delta * x for x in plain]
    inputs = to_eval(ckks.encrypt(message, setup.secret, primes, roots, bench.rng))
    input_addr = setup.put_pairs(inputs)
    half, rows = ckks.rescale_key(primes)
    key_addr = setup.constant_limbs([value for row in rows for value in row])
    final = pairs - 1
    output_addr = bench.buffer(2 * final * limb, output=True)

    # ONE JOB
    # The model runs the command as RESCALE with the same operands, which is the arithmetic that the
    # specification gives sequence 14, and the ring then gets the MOD_LOWER descriptor in its slot.
    ctx = bench.context(0)
    ctx.begin(job_number, setup.params)
    for i in range(pairs):
        ctx.add(cmd.load(4 + 2 * i, input_addr + 2 * i * limb, logn, cnt=1, stride=limb,
                         pidx=first + i))
    position = len(ctx.job.descriptors)
    ctx.add(cmd.rescale(4, 4, SCRATCH, pairs, key_addr, limb, half, first=first))
    ctx.add(cmd.free(4 + 2 * final, cnt=1))
    for i in range(final):
        ctx.add(cmd.store(4 + 2 * i, output_addr + 2 * i * limb, logn, cnt=1, stride=limb,
                          pidx=first + i))
    job = ctx.end()
    switch = cmd.procedure(cmd.DESC_MOD_LOWER, SWITCH_SEQ, (4, 4, SCRATCH), addr0=key_addr,
                           stride0=limb, imm0=half, imm1=pairs << 16 | first)
    bench.preload(bench.data, ctx.ring_base + BEAT_BYTES * job.slots[position], switch)
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=400000)
    bench.compare([(output_addr, 2 * final * limb)])

    # DEFINITION
    # Each coefficient, taken by CRT over the primes of the level, becomes round(c / q_l).
    expected = to_eval(ckks.rescale_exact(to_coef(inputs), primes))
    words = bench.data.read_words(output_addr, 2 * final * degree).reshape(final, 2, degree)
    for i in range(final):
        for poly in range(2):
            if not np.array_equal(words[i, poly], expected[i][poly]):
                raise ValueError(f"model result differs from round(c / q_l) in prime {first + i}")

    # round(t v / Q') must give the plaintext back.
    smaller = math.prod(primes[:final])
    values = ckks.phase(to_coef([(words[i, 0], words[i, 1]) for i in range(final)]), setup.secret,
                        primes[:final], roots[:final])
    decoded = [(PLAIN_MODULUS * v + smaller // 2) // smaller % PLAIN_MODULUS for v in values]
    if decoded != plain:
        raise ValueError("model BFV modulus switching does not decrypt")
    print(f"peak {job.peak} pages, primes {list(used)} of {len(setup.primes)}, "
          f"immediate 1 {pairs << 16 | first:#010x}")
    setup.finish(ctx, job_number)
