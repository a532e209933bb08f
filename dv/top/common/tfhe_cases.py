import numpy as np

import lmfmodel as m
from lmfmodel import bench as b
from lmfmodel import command as cmd
from lmfmodel import tfhe


def _setup(outdir, lanes, pages, degree, base_log, levels, seed):
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    q = m.ntt_primes(31, degree, count=2)[1]
    psi = m.primitive_root_2n(q, degree)
    bench.start(microcode=True)
    bench.line("latency data 8 160")
    bench.line("pressure data 70 60 70 60 60")
    bench.line("latency key 8 240")
    bench.line("pressure key 0 0 60 50 0")
    prime = bench.prime(q, psi, degree)
    params = cmd.ParamSet(degree.bit_length() - 1, [prime], base_log, levels)
    return bench, q, psi, params


def _message(rng, degree, q):
    return rng.integers(0, 8, size=degree, dtype=np.uint64) * np.uint64(q // 8)


def _check_phase(what, phase, expected, q):
    error = int(np.abs(tfhe.centered(m.mod_sub(phase, expected, q), q)).max())
    if error >= q // 16:
        raise ValueError(f"model {what} does not decrypt, error {error}")
    return error


def _finish(bench, ctx, job_number):
    bench.read(ctx.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF0F)
    bench.read(ctx.reg("JOB_NUMBER"), job_number)
    bench.read(ctx.reg("RING_HEAD"), ctx.tail)
    bench.read(b.ERRLOG_STATUS, 0)
    bench.line("idle data 16 2000")
    bench.read(b.STATUS, b.STATUS_INIT_DONE | b.STATUS_IDLE)
    bench.save()


def cmux_case(outdir, lanes, pages, degree, base_log, levels, job_number):
    """CMUX with a selector of 1 into a new run, of 0 in place of d0, and of 1 in place of d1."""
    bench, q, psi, params = _setup(outdir, lanes, pages, degree, base_log, levels, degree + 1)
    rng = bench.rng
    logn = params.logn
    limb_bytes = 4 * degree

    # CIPHERTEXTS AND SELECTOR KEYS
    secret = rng.integers(0, 2, size=degree, dtype=np.uint64)
    messages = [_message(rng, degree, q) for _ in range(2)]
    d0 = tfhe.rlwe_encrypt(messages[0], secret, q, rng)
    d1 = tfhe.rlwe_encrypt(messages[1], secret, q, rng)
    keys = {}
    for bit in (1, 0):
        mu = np.zeros(degree, dtype=np.uint64)
        mu[0] = bit
        keys[bit] = bench.put_limbs(tfhe.rgsw_key_limbs(mu, secret, q, psi, base_log, levels, rng),
                                    key=True)
    input_addr = bench.put_limbs([d0[0], d0[1], d1[0], d1[1]])
    output_addr = [bench.buffer(2 * limb_bytes, output=True) for _ in range(3)]

    # ONE JOB
    ctx = bench.context(0)
    ctx.begin(job_number, params)
    ctx.add(cmd.load(4, input_addr, logn, cnt=3, stride=limb_bytes))
    ctx.add(cmd.cmux(4, 6, 8, 32, keys[1], limb_bytes, pidx=0))
    ctx.add(cmd.store(8, output_addr[1], logn, cnt=1, stride=limb_bytes))
    ctx.add(cmd.free(8, cnt=1))
    ctx.add(cmd.cmux(4, 6, 4, 32, keys[0], limb_bytes, pidx=0))
    ctx.add(cmd.store(4, output_addr[0], logn, cnt=1, stride=limb_bytes))
    ctx.add(cmd.cmux(4, 6, 6, 32, keys[1], limb_bytes, pidx=0))
    ctx.add(cmd.store(6, output_addr[2], logn, cnt=1, stride=limb_bytes))
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=200000)
    bench.compare([(address, 2 * limb_bytes) for address in output_addr])

    errors = []
    for output, bit in ((0, 0), (1, 1), (2, 1)):
        result = bench.data.read_words(output_addr[output], 2 * degree).reshape(2, degree)
        errors.append(_check_phase(f"CMUX {output + 1} with selector {bit}",
                                   tfhe.rlwe_phase(result[0], result[1], secret, q),
                                   messages[bit], q))
    print(f"peak {job.peak} pages, decryption errors {errors} of {q // 16}")
    _finish(bench, ctx, job_number)


def sample_extract_case(outdir, lanes, pages, degree, job_number):
    """Samples 0 to 2 in one command, and N - 2 and N - 1 in another."""
    bench, q, psi, params = _setup(outdir, lanes, pages, degree, 0, 0, degree + 2)
    rng = bench.rng
    logn = params.logn
    limb_bytes = 4 * degree

    secret = rng.integers(0, 2, size=degree, dtype=np.uint64)
    message = _message(rng, degree, q)
    a, b_poly = tfhe.rlwe_encrypt(message, secret, q, rng)
    input_addr = bench.put_limbs([a, b_poly])
    runs = [(0, 3), (degree - 2, 2)]
    outputs = []
    for first, count in runs:
        masks = bench.buffer(count * limb_bytes, output=True)
        bodies = bench.buffer(limb_bytes, output=True)
        outputs.append((first, count, masks, bodies))

    ctx = bench.context(0)
    ctx.begin(job_number, params)
    ctx.add(cmd.load(4, input_addr, logn, cnt=1, stride=limb_bytes))
    for first, count, masks, bodies in outputs:
        ctx.add(cmd.sample_extract(4, 40, first, count, masks, limb_bytes, bodies, pidx=0))
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=200000)
    bench.compare([region for _, count, masks, bodies in outputs
                   for region in ((masks, count * limb_bytes), (bodies, limb_bytes))])

    # Each sample must decrypt to its coefficient of the message, and the body limb is X^-first b.
    worst = 0
    for first, count, masks, bodies in outputs:
        body_limb = bench.data.read_words(bodies, degree)
        shifted = m.monomial_mul(b_poly, (2 * degree - first) % (2 * degree), q)
        if not np.array_equal(body_limb, shifted):
            raise ValueError(f"model body limb of first index {first} is not X^-first b")
        for i in range(count):
            mask = bench.data.read_words(masks + i * limb_bytes, degree)
            inner = int(sum(int(x) * int(y) for x, y in zip(mask, secret)) % q)
            phase = (int(body_limb[i]) - inner) % q
            error = _check_phase(f"sample {first + i}", np.array([phase], dtype=np.uint64),
                                 message[first + i:first + i + 1], q)
            worst = max(worst, error)
    print(f"peak {job.peak} pages, decryption error {worst} of {q // 16}")
    _finish(bench, ctx, job_number)


def blind_rotate_case(outdir, lanes, pages, degree, base_log, levels, first, count, job_number):
    """Steps first to first + count - 1 of a blind rotation, with a_i from a switched LWE mask."""
    bench, q, psi, params = _setup(outdir, lanes, pages, degree, base_log, levels, degree + 3)
    rng = bench.rng
    logn = params.logn
    limb_bytes = 4 * degree
    two_n = 2 * degree

    # LWE SAMPLE, TEST POLYNOMIAL AND BOOTSTRAPPING KEYS
    secret = rng.integers(0, 2, size=degree, dtype=np.uint64)
    mask = rng.integers(0, q, size=degree, dtype=np.uint64)
    body = (int(sum(int(x) * int(y) for x, y in zip(mask, secret))) + q // 4 + 3) % q
    switched = m.rounded_div(mask, two_n, q) % two_n
    body_switched = (body * two_n + q // 2) // q % two_n
    test_poly = _message(rng, degree, q)
    start = m.monomial_mul(test_poly, (two_n - body_switched) % two_n, q)
    acc = tfhe.rlwe_encrypt(start, secret, q, rng)
    keys = []
    for i in range(first, first + count):
        mu = np.zeros(degree, dtype=np.uint64)
        mu[0] = secret[i]
        keys.append(tfhe.rgsw_key_limbs(mu, secret, q, psi, base_log, levels, rng))
    key_addr = bench.put_limbs(np.concatenate(keys), key=True)
    input_addr = bench.put_limbs([acc[0], acc[1], mask])
    output_addr = bench.buffer(2 * limb_bytes, output=True)

    ctx = bench.context(0)
    ctx.begin(job_number, params)
    ctx.add(cmd.load(4, input_addr, logn, cnt=2, stride=limb_bytes))
    ctx.add(cmd.uop("RDIV", dst=6, src0=6, logn=logn, imm=two_n))
    ctx.add(cmd.blind_rotate(4, 6, 32, first, count, key_addr, limb_bytes, 0, levels))
    ctx.add(cmd.store(4, output_addr, logn, cnt=1, stride=limb_bytes))
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=150000)
    bench.compare([(output_addr, 2 * limb_bytes)])

    # The accumulator must hold X^(sum of a_i s_i - b) times the test polynomial.
    rotation = (int(sum(int(switched[i]) * int(secret[i]) for i in range(first, first + count)))
                - body_switched) % two_n
    result = bench.data.read_words(output_addr, 2 * degree).reshape(2, degree)
    error = _check_phase("blind rotation", tfhe.rlwe_phase(result[0], result[1], secret, q),
                         m.monomial_mul(test_poly, rotation, q), q)
    print(f"peak {job.peak} pages, rotation {rotation}, decryption error {error} of {q // 16}")
    _finish(bench, ctx, job_number)


def lwe_keyswitch_case(outdir, lanes, pages, degree, small_dim, base_log, levels, runs, job_number):
    """Key switching of an LWE sample of dimension N to dimension n, over the index runs given."""
    bench, q, psi, params = _setup(outdir, lanes, pages, degree, base_log, levels, degree + 4)
    rng = bench.rng
    logn = params.logn
    limb_bytes = 4 * degree

    # INPUT SAMPLE, ACCUMULATOR AND KEY ROWS
    secret = rng.integers(0, 2, size=degree, dtype=np.uint64)
    small_secret = rng.integers(0, 2, size=small_dim, dtype=np.uint64)
    mask = rng.integers(0, q, size=degree, dtype=np.uint64)
    body = (int(sum(int(x) * int(y) for x, y in zip(mask, secret))) + q // 8 + 5) % q
    start = np.zeros(degree, dtype=np.uint64)
    start[small_dim] = body
    weights = m.gadget_weights(q, base_log, levels)
    rows = {}
    for first, count in runs:
        for i in range(first, first + count):
            for j in range(levels):
                row = np.zeros(degree, dtype=np.uint64)
                row[:small_dim] = rng.integers(0, q, size=small_dim, dtype=np.uint64)
                noise = int(rng.integers(-4, 5))
                inner = int(sum(int(x) * int(y) for x, y in zip(row[:small_dim], small_secret)))
                row[small_dim] = (inner + int(secret[i]) * weights[j] + noise) % q
                rows[i, j] = m.to_mont(m.mod_neg(row, q), q)
    key_addr = {first: bench.put_limbs([rows[i, j] for i in range(first, first + count)
                                        for j in range(levels)], key=True)
                for first, count in runs}
    input_addr = bench.put_limbs([mask, start])
    output_addr = bench.buffer(limb_bytes, output=True)

    ctx = bench.context(0)
    ctx.begin(job_number, params)
    ctx.add(cmd.load(4, input_addr, logn, cnt=1, stride=limb_bytes))
    for first, count in runs:
        ctx.add(cmd.lwe_keyswitch(4, 5, 32, first, count, key_addr[first], limb_bytes, 0, levels))
    ctx.add(cmd.store(5, output_addr, logn))
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=60000)
    bench.compare([(output_addr, limb_bytes)])

    # The new sample's phase under the small key must be b minus the switched part of <a, s>.
    result = bench.data.read_words(output_addr, degree)
    if result[small_dim + 1:].any():
        raise ValueError("model key switching wrote above word n")
    indices = [i for first, count in runs for i in range(first, first + count)]
    inner = int(sum(int(result[k]) * int(small_secret[k]) for k in range(small_dim)))
    phase = (int(result[small_dim]) - inner) % q
    expected = (body - sum(int(mask[i]) * int(secret[i]) for i in indices)) % q
    error = _check_phase("key switching", np.array([phase], dtype=np.uint64),
                         np.array([expected], dtype=np.uint64), q)
    print(f"peak {job.peak} pages, decryption error {error} of {q // 16}")
    _finish(bench, ctx, job_number)
