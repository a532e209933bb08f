import math

import numpy as np

import lmfmodel as m
from lmfmodel import bench as b
from lmfmodel import ckks
from lmfmodel import command as cmd
from lmfmodel.arith import MONT_R, to_mont
from lmfmodel.twiddle import intt_from_table, ntt_from_table, twiddle_table

SCRATCH = 64


class Setup:
    def __init__(self, outdir, lanes, pages, degree, prime_count, seed, bench=None, bits=31):
        """A parameter set, on a new bench unless one is given for a later job."""
        self.degree = degree
        self.lanes = lanes
        self.limb_bytes = 4 * degree
        self.primes = m.ntt_primes(bits, degree, count=prime_count)
        self.roots = [m.primitive_root_2n(q, degree) for q in self.primes]
        if bench is None:
            bench = b.Bench(outdir, lanes, pages, seed=seed)
            bench.start(microcode=True)
            bench.line("latency data 8 160")
            bench.line("pressure data 70 60 70 60 60")
            bench.line("latency key 8 240")
            bench.line("pressure key 0 0 60 50 0")
        self.bench = bench
        entries = [bench.prime(q, psi, degree) for q, psi in zip(self.primes, self.roots)]
        self.params = cmd.ParamSet(degree.bit_length() - 1, entries)
        self.forward = [twiddle_table(q, degree, psi, lanes)
                        for q, psi in zip(self.primes, self.roots)]
        self.inverse = [twiddle_table(q, degree, psi, lanes, True)
                        for q, psi in zip(self.primes, self.roots)]
        self.secret = ckks.secret_key(bench.rng, degree)
        self.weight = sum(1 for x in self.secret if x)

    def slots(self):
        rng = self.bench.rng
        half = self.degree // 2
        return rng.uniform(-1, 1, half) + 1j * rng.uniform(-1, 1, half)

    def to_eval(self, pairs):
        return [tuple(ntt_from_table(limb, self.primes[i], self.forward[i], self.lanes)
                      for limb in pair) for i, pair in enumerate(pairs)]

    def to_coef(self, pairs):
        return [tuple(intt_from_table(limb, self.primes[i], self.inverse[i], self.lanes)
                      for limb in pair) for i, pair in enumerate(pairs)]

    def put_pairs(self, pairs):
        return self.bench.put_limbs([limb for pair in pairs for limb in pair])

    def load_pairs(self, ctx, handle, address, count):
        for i in range(count):
            ctx.add(cmd.load(handle + 2 * i, address + 2 * i * self.limb_bytes, self.params.logn,
                             cnt=1, stride=self.limb_bytes, pidx=i))

    def store_pairs(self, ctx, handle, address, count):
        for i in range(count):
            ctx.add(cmd.store(handle + 2 * i, address + 2 * i * self.limb_bytes, self.params.logn,
                              cnt=1, stride=self.limb_bytes, pidx=i))

    def read_pairs(self, address, count):
        words = self.bench.data.read_words(address, 2 * count * self.degree)
        words = words.reshape(count, 2, self.degree)
        return [(words[i, 0], words[i, 1]) for i in range(count)]

    def constant_limbs(self, values):
        limbs = [np.full(self.degree, value, dtype=np.uint64) for value in values]
        return self.bench.put_limbs(limbs, key=True)

    def decode_error(self, pairs, primes, scale, slots):
        """Largest slot error of the decrypted pairs, given in evaluation form."""
        coefficients = self.to_coef(pairs)
        values = ckks.phase(coefficients, self.secret, primes, self.roots[:len(primes)])
        return float(np.abs(ckks.decode(values, scale, self.degree) - slots).max())

    def finish(self, ctx, job_number):
        bench = self.bench
        bench.read(ctx.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF0F)
        bench.read(ctx.reg("JOB_NUMBER"), job_number)
        bench.read(ctx.reg("RING_HEAD"), ctx.tail)
        bench.read(b.ERRLOG_STATUS, 0)
        bench.line("idle data 16 2000")
        bench.read(b.STATUS, b.STATUS_INIT_DONE | b.STATUS_IDLE)
        bench.save()


def _same(what, seen, expected):
    for i, (pair, other) in enumerate(zip(seen, expected)):
        for poly in range(2):
            if not np.array_equal(pair[poly], other[poly]):
                raise ValueError(f"model {what} differs from the direct computation in prime {i}")


def rescale_case(outdir, lanes, pages, degree, prime_count, steps, job_number):
    """Encrypt at the full modulus with scale delta times the dropped primes, then rescale steps
    times in place."""
    setup = Setup(outdir, lanes, pages, degree, prime_count, degree + 0x13)
    bench, primes, logn = setup.bench, setup.primes, setup.params.logn
    delta = 2.0 ** 26
    scale = delta * math.prod(primes[prime_count - steps:])
    slots = setup.slots()
    message = ckks.encode(slots, scale, degree)
    pairs = setup.to_eval(ckks.encrypt(message, setup.secret, primes, setup.roots, bench.rng))
    input_addr = setup.put_pairs(pairs)

    # one key table per level, since every row depends on the prime dropped
    keys = []
    for level in range(prime_count, prime_count - steps, -1):
        half, rows = ckks.rescale_key(primes[:level])
        keys.append((level, half, setup.constant_limbs([value for row in rows for value in row])))
    final = prime_count - steps
    output_addr = bench.buffer(2 * final * setup.limb_bytes, output=True)

    ctx = bench.context(0)
    ctx.begin(job_number, setup.params)
    setup.load_pairs(ctx, 4, input_addr, prime_count)
    for level, half, key_addr in keys:
        ctx.add(cmd.rescale(4, 4, SCRATCH, level, key_addr, setup.limb_bytes, half))
        ctx.add(cmd.free(4 + 2 * (level - 1), cnt=1))
    setup.store_pairs(ctx, 4, output_addr, final)
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=400000)
    bench.compare([(output_addr, 2 * final * setup.limb_bytes)])

    # independent result: round(c / q) on the integers, step by step
    expected = setup.to_coef(pairs)
    for level in range(prime_count, final, -1):
        expected = ckks.rescale_exact(expected, primes[:level])
    result = setup.read_pairs(output_addr, final)
    _same("rescale", result, setup.to_eval(expected))

    error = setup.decode_error(result, primes[:final], delta, slots)
    bound = (ckks.fresh_bound(degree, setup.weight) / scale * delta
             + steps * ckks.rescale_bound(degree, setup.weight)) / delta
    if error > bound:
        raise ValueError(f"model rescale decrypts with error {error:.3g}, bound {bound:.3g}")
    print(f"peak {job.peak} pages, slot error {error:.3g}, bound {bound:.3g}")
    setup.finish(ctx, job_number)


def mod_lower_case(outdir, lanes, pages, degree, prime_count, kept, job_number):
    setup = Setup(outdir, lanes, pages, degree, prime_count, degree + 0x15)
    bench, primes = setup.bench, setup.primes
    delta = 2.0 ** 30
    slots = setup.slots()
    message = ckks.encode(slots, delta, degree)
    pairs = setup.to_eval(ckks.encrypt(message, setup.secret, primes, setup.roots, bench.rng))
    input_addr = setup.put_pairs(pairs)
    output_addr = bench.buffer(2 * kept * setup.limb_bytes, output=True)

    ctx = bench.context(0)
    ctx.begin(job_number, setup.params)
    setup.load_pairs(ctx, 4, input_addr, prime_count)
    ctx.add(cmd.mod_lower(4, 4 + 2 * prime_count, kept))
    ctx.add(cmd.free(4, cnt=2 * prime_count - 1))
    setup.store_pairs(ctx, 4 + 2 * prime_count, output_addr, kept)
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=200000)
    bench.compare([(output_addr, 2 * kept * setup.limb_bytes)])

    result = setup.read_pairs(output_addr, kept)
    _same("modulus lowering", result, pairs[:kept])
    error = setup.decode_error(result, primes[:kept], delta, slots)
    bound = ckks.fresh_bound(degree, setup.weight) / delta
    if error > bound:
        raise ValueError(f"model modulus lowering decrypts with error {error:.3g}, "
                         f"bound {bound:.3g}")
    print(f"peak {job.peak} pages, slot error {error:.3g}, bound {bound:.3g}")
    setup.finish(ctx, job_number)


def mod_raise_case(outdir, lanes, pages, degree, prime_count, job_number):
    """A ciphertext of prime 0 alone, lifted to every prime of the job."""
    setup = Setup(outdir, lanes, pages, degree, prime_count, degree + 0x14)
    bench, primes = setup.bench, setup.primes
    q0 = primes[0]
    delta = 2.0 ** 20
    slots = setup.slots()
    message = ckks.encode(slots, delta, degree)
    level0 = ckks.encrypt(message, setup.secret, primes[:1], setup.roots[:1], bench.rng)
    input_addr = setup.put_pairs(setup.to_eval(level0))
    half, key_values = ckks.raise_key(q0, primes)
    key_addr = setup.constant_limbs(key_values)
    output_addr = bench.buffer(2 * prime_count * setup.limb_bytes, output=True)

    ctx = bench.context(0)
    ctx.begin(job_number, setup.params)
    setup.load_pairs(ctx, 4, input_addr, 1)
    ctx.add(cmd.mod_raise(4, 8, SCRATCH, key_addr, setup.limb_bytes, half))
    setup.store_pairs(ctx, 8, output_addr, prime_count)
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=300000)
    bench.compare([(output_addr, 2 * prime_count * setup.limb_bytes)])

    result = setup.read_pairs(output_addr, prime_count)
    _same("modulus raising", result, setup.to_eval(ckks.lift_exact(level0[0], q0, primes)))

    # The phase modulo Q is the phase modulo q0 plus q0 I, with I no larger than (1 + |s|_1) / 2.
    values = ckks.phase(setup.to_coef(result), setup.secret, primes, setup.roots)
    small = ckks.centred([v % q0 for v in values], q0)
    overflow = max(abs(v - s) // q0 for v, s in zip(values, small))
    if overflow > (1 + setup.weight) // 2 + 1:
        raise ValueError(f"model modulus raising leaves a multiple {overflow} of q0")
    error = float(np.abs(ckks.decode(small, delta, degree) - slots).max())
    bound = ckks.fresh_bound(degree, setup.weight) / delta
    if error > bound:
        raise ValueError(f"model modulus raising decrypts with error {error:.3g}, "
                         f"bound {bound:.3g}")
    print(f"peak {job.peak} pages, multiple of q0 up to {overflow}, slot error {error:.3g}, "
          f"bound {bound:.3g}")
    setup.finish(ctx, job_number)


def put_switching_key(setup, rows):
    """Key limbs in evaluation and Montgomery form at their host limb index."""
    slots = ckks.key_slots(rows, len(rows[0]))
    limbs = [np.zeros(setup.degree, dtype=np.uint64)] * (max(slots) + 1)
    for index, (t, limb) in slots.items():
        q = setup.primes[t]
        limbs[index] = to_mont(ntt_from_table(limb, q, setup.forward[t], setup.lanes), q)
    return setup.bench.put_limbs(limbs, key=True)


def switching_bound(setup, levels, alpha, primes=None):
    """Key noise over P and the error of ModDown, which is below k on c0 and on c1."""
    primes = primes or setup.primes
    special = math.prod(primes[levels:])
    digit_sum = sum(alpha * math.prod(digit) for digit in ckks.digits(primes, levels, alpha))
    return setup.degree * digit_sum * 6 * ckks.SIGMA / special + alpha * (1 + setup.weight)


def _check_lowered(what, result, expected, rounded, primes, alpha):
    """result must equal the integer computation, and differ from round(c / P) by less than k."""
    _same(what, result, expected)
    modulus = math.prod(primes)
    for poly in range(2):
        seen = ckks.crt([pair[poly] for pair in result], primes)
        exact = ckks.crt([pair[poly] for pair in rounded], primes)
        worst = max(abs(e) for e in ckks.centred([(s - e) % modulus for s, e in zip(seen, exact)],
                                                 modulus))
        if worst > alpha:
            raise ValueError(f"{what} is {worst} away from round(c / P), more than k = {alpha}")


def keyswitch_case(outdir, lanes, pages, degree, levels, alpha, job_number):
    """Relinearization key switching of a random d from s^2 to s over levels primes, with digits
    of alpha primes and alpha special primes."""
    setup = Setup(outdir, lanes, pages, degree, levels + alpha,
                  degree + 0x12 + 16 * alpha + levels)
    bench, primes, roots = setup.bench, setup.primes, setup.roots
    limb_bytes = setup.limb_bytes
    digit_count = -(-levels // alpha)
    rng = bench.rng
    square = ckks.square(setup.secret, degree)
    coefficients = [rng.integers(0, q, size=degree, dtype=np.uint64) for q in primes[:levels]]
    d_eval = [ntt_from_table(limb, primes[i], setup.forward[i], lanes)
              for i, limb in enumerate(coefficients)]
    input_addr = bench.put_limbs(d_eval)
    rows = ckks.switching_key(square, setup.secret, primes, roots, rng, levels, alpha)
    key_addr = put_switching_key(setup, rows)
    table_addr = setup.constant_limbs(ckks.conversion_table(primes, levels))
    output_addr = bench.buffer(2 * levels * limb_bytes, output=True)

    ctx = bench.context(0)
    ctx.begin(job_number, setup.params)
    for i in range(levels):
        ctx.add(cmd.load(4 + i, input_addr + i * limb_bytes, setup.params.logn, pidx=i))
    ctx.add(cmd.keyswitch(4, 12, SCRATCH, key_addr, limb_bytes, table_addr, limb_bytes, alpha,
                          digit_count))
    setup.store_pairs(ctx, 12, output_addr, levels)
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=1500000)
    bench.compare([(output_addr, 2 * levels * limb_bytes)])

    # the same switch on integers, then c0 + c1 s against d s^2
    result = setup.to_coef(setup.read_pairs(output_addr, levels))
    expected, rounded = ckks.switch_exact(coefficients, rows, primes, roots, levels)
    _check_lowered("model key switching", result, expected, rounded, primes[:levels], alpha)
    values = ckks.phase(result, setup.secret, primes[:levels], roots[:levels])
    modulus = math.prod(primes[:levels])
    target = ckks.crt([m.negacyclic_mul_ntt(coefficients[i], ckks.reduce(square, q), q, roots[i])
                       for i, q in enumerate(primes[:levels])], primes[:levels])
    error = max(abs(e) for e in ckks.centred([(v - t) % modulus for v, t in zip(values, target)],
                                             modulus))
    bound = switching_bound(setup, levels, alpha)
    if error > bound:
        raise ValueError(f"model key switching leaves error {error}, bound {bound:.0f}")
    print(f"peak {job.peak} pages, error {error}, bound {bound:.0f}")
    setup.finish(ctx, job_number)


def bfv_mod_switch_case(outdir, lanes, pages, degree, prime_count, job_number):
    """BFV ciphertext with plaintext modulus 65,537 switched from Q to Q / q in place."""
    setup = Setup(outdir, lanes, pages, degree, prime_count, degree + 0x1E)
    bench, primes, roots = setup.bench, setup.primes, setup.roots
    plain_modulus = 65537
    modulus = math.prod(primes)
    plain = [int(x) for x in bench.rng.integers(0, plain_modulus, size=degree)]
    delta = modulus // plain_modulus
    pairs = setup.to_eval(ckks.encrypt([delta * x for x in plain], setup.secret, primes, roots,
                                       bench.rng))
    input_addr = setup.put_pairs(pairs)
    half, rows = ckks.rescale_key(primes)
    key_addr = setup.constant_limbs([value for row in rows for value in row])
    final = prime_count - 1
    output_addr = bench.buffer(2 * final * setup.limb_bytes, output=True)

    ctx = bench.context(0)
    ctx.begin(job_number, setup.params)
    setup.load_pairs(ctx, 4, input_addr, prime_count)
    ctx.add(cmd.bfv_mod_switch(4, 4, SCRATCH, prime_count, key_addr, setup.limb_bytes, half))
    ctx.add(cmd.free(4 + 2 * final, cnt=1))
    setup.store_pairs(ctx, 4, output_addr, final)
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=400000)
    bench.compare([(output_addr, 2 * final * setup.limb_bytes)])

    result = setup.read_pairs(output_addr, final)
    _same("BFV modulus switching", result,
          setup.to_eval(ckks.rescale_exact(setup.to_coef(pairs), primes)))

    # round(t v / Q') must give the plaintext back, and the noise is reported against Q' / 2t.
    smaller = math.prod(primes[:final])
    values = ckks.phase(setup.to_coef(result), setup.secret, primes[:final], roots[:final])
    decoded = [(plain_modulus * v + smaller // 2) // smaller % plain_modulus for v in values]
    if decoded != plain:
        raise ValueError("model BFV modulus switching does not decrypt")
    offsets = [(v - smaller * x // plain_modulus) % smaller for v, x in zip(values, decoded)]
    noise = max(abs(e) for e in ckks.centred(offsets, smaller))
    print(f"peak {job.peak} pages, noise {noise:.3g} of {smaller // (2 * plain_modulus):.3g}")
    setup.finish(ctx, job_number)


def cmult_case(outdir, lanes, pages, degree, levels, alpha, job_number):
    """Product of two ciphertexts at scale delta over levels primes: CMULT with digits of alpha
    primes and alpha special primes, then RESCALE by the last prime of Q."""
    setup = Setup(outdir, lanes, pages, degree, levels + alpha,
                  degree + 0x10 + 16 * alpha + levels)
    bench, primes, roots = setup.bench, setup.primes, setup.roots
    limb_bytes = setup.limb_bytes
    digit_count = -(-levels // alpha)
    delta = 2.0 ** 30
    slots = [setup.slots(), setup.slots()]
    inputs, addresses = [], []
    for values in slots:
        message = ckks.encode(values, delta, degree)
        pairs = setup.to_eval(ckks.encrypt(message, setup.secret, primes[:levels], roots[:levels],
                                           bench.rng))
        inputs.append(pairs)
        addresses.append(setup.put_pairs(pairs))

    # relinearization key with the factor 2^32 that the tensor leaves on d2
    rows = ckks.switching_key(ckks.square(setup.secret, degree), setup.secret, primes, roots,
                              bench.rng, levels, alpha, factor=MONT_R)
    key_addr = put_switching_key(setup, rows)
    table_addr = setup.constant_limbs(ckks.conversion_table(primes, levels))
    half, key_rows = ckks.rescale_key(primes[:levels])
    rescale_addr = setup.constant_limbs([v for row in key_rows for v in row])
    product_addr = bench.buffer(2 * levels * limb_bytes, output=True)
    final = levels - 1
    output_addr = bench.buffer(2 * final * limb_bytes, output=True)

    ctx = bench.context(0)
    ctx.begin(job_number, setup.params)
    setup.load_pairs(ctx, 4, addresses[0], levels)
    setup.load_pairs(ctx, 12, addresses[1], levels)
    ctx.add(cmd.cmult(4, 12, 20, SCRATCH, key_addr, limb_bytes, table_addr, limb_bytes, alpha,
                      digit_count))
    ctx.add(cmd.free(4, cnt=2 * levels - 1))
    ctx.add(cmd.free(12, cnt=2 * levels - 1))
    setup.store_pairs(ctx, 20, product_addr, levels)
    ctx.add(cmd.rescale(20, 20, SCRATCH, levels, rescale_addr, limb_bytes, half))
    ctx.add(cmd.free(20 + 2 * final, cnt=1))
    setup.store_pairs(ctx, 20, output_addr, final)
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=1500000)
    bench.compare([(product_addr, 2 * levels * limb_bytes), (output_addr, 2 * final * limb_bytes)])

    # tensor and switch on integers: d2 as MUL leaves it, (d0, d1) without the factor 2^-32
    coef = [setup.to_coef(pairs) for pairs in inputs]
    tensor = [[], [], []]
    for i, (q, psi) in enumerate(zip(primes[:levels], roots)):
        (a0, a1), (b0, b1) = coef[0][i], coef[1][i]
        tensor[0].append(m.negacyclic_mul_ntt(a0, b0, q, psi))
        tensor[1].append((m.negacyclic_mul_ntt(a0, b1, q, psi)
                          + m.negacyclic_mul_ntt(a1, b0, q, psi)) % np.uint64(q))
        inverse = np.uint64(pow(MONT_R, -1, q))
        tensor[2].append(m.negacyclic_mul_ntt(a1, b1, q, psi) * inverse % np.uint64(q))
    switched, rounded = ckks.switch_exact(tensor[2], rows, primes, roots, levels)
    expected = [tuple((s + d) % np.uint64(q) for s, d in zip(pair, (tensor[0][i], tensor[1][i])))
                for i, (pair, q) in enumerate(zip(switched, primes))]
    rounded = [tuple((s + d) % np.uint64(q) for s, d in zip(pair, (tensor[0][i], tensor[1][i])))
               for i, (pair, q) in enumerate(zip(rounded, primes))]
    product = setup.to_coef(setup.read_pairs(product_addr, levels))
    _check_lowered("model CMULT", product, expected, rounded, primes[:levels], alpha)

    # tensor noise of two fresh ciphertexts, key noise over P and one rounding, over the scale
    scale = delta * delta / primes[levels - 1]
    result = setup.read_pairs(output_addr, final)
    error = setup.decode_error(result, primes[:final], scale, slots[0] * slots[1])
    fresh = ckks.fresh_bound(degree, setup.weight)
    switching = degree * switching_bound(setup, levels, alpha)
    bound = ((2 * delta * fresh + fresh * fresh + switching) / primes[levels - 1]
             + ckks.rescale_bound(degree, setup.weight)) / scale
    if error > bound:
        raise ValueError(f"model CMULT decrypts with error {error:.3g}, bound {bound:.3g}")
    print(f"peak {job.peak} pages, slot error {error:.3g}, bound {bound:.3g}")
    setup.finish(ctx, job_number)


def rotate_case(outdir, lanes, pages, degree, levels, alpha, steps, job_number):
    """Slot rotation by steps: ROTATE with k = 5^steps, digits of alpha primes and alpha special
    primes."""
    setup = Setup(outdir, lanes, pages, degree, levels + alpha,
                  degree + 0x11 + 16 * alpha + levels)
    bench, primes, roots = setup.bench, setup.primes, setup.roots
    limb_bytes = setup.limb_bytes
    digit_count = -(-levels // alpha)
    galois = pow(5, steps, 2 * degree)
    delta = 2.0 ** 30
    slots = setup.slots()
    message = ckks.encode(slots, delta, degree)
    pairs = ckks.encrypt(message, setup.secret, primes[:levels], roots[:levels], bench.rng)
    input_addr = setup.put_pairs(setup.to_eval(pairs))
    rotated = ckks.automorph(setup.secret, galois, degree)
    rows = ckks.switching_key(rotated, setup.secret, primes, roots, bench.rng, levels, alpha)
    key_addr = put_switching_key(setup, rows)
    table_addr = setup.constant_limbs(ckks.conversion_table(primes, levels))
    output_addr = bench.buffer(2 * levels * limb_bytes, output=True)

    ctx = bench.context(0)
    ctx.begin(job_number, setup.params)
    setup.load_pairs(ctx, 4, input_addr, levels)
    ctx.add(cmd.rotate(4, 12, SCRATCH, galois, key_addr, limb_bytes, table_addr, limb_bytes, alpha,
                       digit_count))
    setup.store_pairs(ctx, 12, output_addr, levels)
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=1500000)
    bench.compare([(output_addr, 2 * levels * limb_bytes)])

    # c1(X^k) switched on integers, plus (c0(X^k), 0)
    moved = [tuple(ckks.reduce(ckks.automorph([int(x) for x in limb], galois, degree), q)
                   for limb in pair) for pair, q in zip(pairs, primes)]
    switched, rounded = ckks.switch_exact([pair[1] for pair in moved], rows, primes, roots, levels)
    expected = [((s0 + c0) % np.uint64(q), s1)
                for (s0, s1), (c0, _), q in zip(switched, moved, primes)]
    rounded = [((s0 + c0) % np.uint64(q), s1)
               for (s0, s1), (c0, _), q in zip(rounded, moved, primes)]
    result = setup.read_pairs(output_addr, levels)
    _check_lowered("model rotation", setup.to_coef(result), expected, rounded, primes[:levels],
                   alpha)

    error = setup.decode_error(result, primes[:levels], delta, np.roll(slots, -steps))
    switching = degree * switching_bound(setup, levels, alpha)
    bound = (ckks.fresh_bound(degree, setup.weight) + switching) / delta
    if error > bound:
        raise ValueError(f"model rotation decrypts with error {error:.3g}, bound {bound:.3g}")
    print(f"peak {job.peak} pages, slot error {error:.3g}, bound {bound:.3g}")
    setup.finish(ctx, job_number)


def chain_case(outdir, lanes, pages, degree, levels, steps, other_degree, job_number):
    """One job of CMULT, RESCALE by q_(L-1) and ROTATE by steps, with digits of one prime. The prime
    dropped by the rescale is the special prime of the rotation. A KEYSWITCH job with another degree,
    30-bit primes and digits of two primes follows in the same context."""
    setup = Setup(outdir, lanes, pages, degree, levels + 1, degree + 0x1C + levels)
    bench, primes, roots = setup.bench, setup.primes, setup.roots
    limb_bytes = setup.limb_bytes
    delta = 2.0 ** 30
    slots = [setup.slots(), setup.slots()]
    addresses = []
    for values in slots:
        message = ckks.encode(values, delta, degree)
        pairs = ckks.encrypt(message, setup.secret, primes[:levels], roots[:levels], bench.rng)
        addresses.append(setup.put_pairs(setup.to_eval(pairs)))
    relin = ckks.switching_key(ckks.square(setup.secret, degree), setup.secret, primes, roots,
                               bench.rng, levels, 1, factor=MONT_R)
    relin_addr = put_switching_key(setup, relin)
    relin_table = setup.constant_limbs(ckks.conversion_table(primes, levels))
    half, key_rows = ckks.rescale_key(primes[:levels])
    rescale_addr = setup.constant_limbs([v for row in key_rows for v in row])
    galois = pow(5, steps, 2 * degree)
    rotation = ckks.switching_key(ckks.automorph(setup.secret, galois, degree), setup.secret,
                                  primes[:levels], roots[:levels], bench.rng, levels - 1, 1)
    rotation_addr = put_switching_key(setup, rotation)
    rotation_table = setup.constant_limbs(ckks.conversion_table(primes[:levels], levels - 1))
    final = levels - 1
    output_addr = bench.buffer(2 * final * limb_bytes, output=True)

    ctx = bench.context(0)
    ctx.begin(job_number, setup.params)
    setup.load_pairs(ctx, 4, addresses[0], levels)
    setup.load_pairs(ctx, 12, addresses[1], levels)
    ctx.add(cmd.cmult(4, 12, 20, SCRATCH, relin_addr, limb_bytes, relin_table, limb_bytes, 1,
                      levels))
    ctx.add(cmd.free(4, cnt=2 * levels - 1))
    ctx.add(cmd.free(12, cnt=2 * levels - 1))
    ctx.add(cmd.rescale(20, 20, SCRATCH, levels, rescale_addr, limb_bytes, half))
    ctx.add(cmd.free(20 + 2 * final, cnt=1))
    ctx.add(cmd.rotate(20, 4, SCRATCH, galois, rotation_addr, limb_bytes, rotation_table,
                       limb_bytes, 1, final))
    setup.store_pairs(ctx, 4, output_addr, final)
    job = ctx.end()

    # second job: new degree, new primes, its own secret
    other = Setup(outdir, lanes, pages, other_degree, 4, 0, bench=bench, bits=30)
    coefficients = [bench.rng.integers(0, q, size=other_degree, dtype=np.uint64)
                    for q in other.primes[:2]]
    d_addr = bench.put_limbs([ntt_from_table(limb, other.primes[i], other.forward[i], lanes)
                              for i, limb in enumerate(coefficients)])
    square = ckks.square(other.secret, other_degree)
    rows = ckks.switching_key(square, other.secret, other.primes, other.roots, bench.rng, 2, 2)
    key_addr = put_switching_key(other, rows)
    table_addr = other.constant_limbs(ckks.conversion_table(other.primes, 2))
    switched_addr = bench.buffer(4 * other.limb_bytes, output=True)
    ctx.begin(job_number + 1, other.params)
    for i in range(2):
        ctx.add(cmd.load(4 + i, d_addr + i * other.limb_bytes, other.params.logn, pidx=i))
    ctx.add(cmd.keyswitch(4, 8, SCRATCH, key_addr, other.limb_bytes, table_addr, other.limb_bytes,
                          2, 1))
    other.store_pairs(ctx, 8, switched_addr, 2)
    second = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=3000000)
    ctx.wait_record(second.record, timeout=1000000)
    bench.compare([(output_addr, 2 * final * limb_bytes), (switched_addr, 4 * other.limb_bytes)])

    # rotated product of the slots at scale delta^2 / q_(L-1)
    scale = delta * delta / primes[levels - 1]
    result = setup.read_pairs(output_addr, final)
    error = setup.decode_error(result, primes[:final], scale, np.roll(slots[0] * slots[1], -steps))
    fresh = ckks.fresh_bound(degree, setup.weight)
    relinearization = degree * switching_bound(setup, levels, 1)
    rotating = degree * switching_bound(setup, final, 1, primes[:levels])
    bound = ((2 * delta * fresh + fresh * fresh + relinearization) / primes[levels - 1]
             + ckks.rescale_bound(degree, setup.weight) + rotating) / scale
    if error > bound:
        raise ValueError(f"model chain decrypts with error {error:.3g}, bound {bound:.3g}")

    switched = other.to_coef(other.read_pairs(switched_addr, 2))
    expected, rounded = ckks.switch_exact(coefficients, rows, other.primes, other.roots, 2)
    _check_lowered("model key switching of the second job", switched, expected, rounded,
                   other.primes[:2], 2)
    print(f"peaks {job.peak} and {second.peak} pages, slot error {error:.3g}, bound {bound:.3g}")
    setup.finish(ctx, job_number + 1)
