import numpy as np

from lmfmodel import bfv, ckks
from lmfmodel import command as cmd

from ckks_cases import SCRATCH, Setup, _check_lowered, put_switching_key


def bfv_mul_case(outdir, lanes, pages, degree, plain_modulus, job_number):
    """Product of two BFV ciphertexts over one prime, relinearized with q1 as the special prime."""
    setup = Setup(outdir, lanes, pages, degree, 3, degree + 0x17 + plain_modulus)
    bench, primes, roots = setup.bench, setup.primes, setup.roots
    q0, psi = primes[0], roots[0]
    limb_bytes = setup.limb_bytes
    bfv.check_limits(degree, primes, plain_modulus)
    plain = [[int(x) for x in bench.rng.integers(0, plain_modulus, size=degree)] for _ in range(2)]
    inputs = [bfv.encrypt(x, plain_modulus, setup.secret, q0, psi, bench.rng) for x in plain]
    addresses = [setup.put_pairs(setup.to_eval([pair])) for pair in inputs]

    square = ckks.square(setup.secret, degree)
    rows = ckks.switching_key(square, setup.secret, primes[:2], roots[:2], bench.rng, 1, 1)
    key_addr = put_switching_key(setup, rows)
    table_addr = setup.constant_limbs(bfv.conversion_table(primes))
    output_addr = bench.buffer(2 * limb_bytes, output=True)

    ctx = bench.context(0)
    ctx.begin(job_number, setup.params)
    setup.load_pairs(ctx, 4, addresses[0], 1)
    setup.load_pairs(ctx, 12, addresses[1], 1)
    ctx.add(cmd.bfv_mul(4, 12, 20, SCRATCH, key_addr, limb_bytes, table_addr, limb_bytes,
                        plain_modulus, q0 // 2))
    ctx.add(cmd.free(4, cnt=1))
    ctx.add(cmd.free(12, cnt=1))
    setup.store_pairs(ctx, 20, output_addr, 1)
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=1500000)
    bench.compare([(output_addr, 2 * limb_bytes)])

    # round(t d / q0) on the integers, then the switch of d2 on the integers
    scaled = bfv.scale_exact(bfv.tensor_exact(*inputs, q0), plain_modulus, q0)
    switched, rounded = ckks.switch_exact([scaled[2]], rows, primes[:2], roots[:2], 1)
    expected = [tuple((s + d) % np.uint64(q0) for s, d in zip(switched[0], scaled[:2]))]
    rounded = [tuple((s + d) % np.uint64(q0) for s, d in zip(rounded[0], scaled[:2]))]
    result = setup.to_coef(setup.read_pairs(output_addr, 1))
    _check_lowered("model BFV multiply", result, expected, rounded, primes[:1], 1)

    product = bfv.plain_product(*plain, plain_modulus)
    if bfv.decrypt(result[0], setup.secret, q0, psi, plain_modulus) != product:
        raise ValueError("model BFV multiply does not decrypt to the plaintext product")
    noise = bfv.noise(result[0], setup.secret, q0, psi, product, plain_modulus)
    print(f"peak {job.peak} pages, noise {noise} of {bfv.delta(q0, plain_modulus) // 2}")
    setup.finish(ctx, job_number)
