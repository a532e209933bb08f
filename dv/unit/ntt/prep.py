#!/usr/bin/env python3
import functools
import os
import sys

import galois
import numpy as np

MONT = 1 << 32
MODEL_PAGES = 2048

# script commands, as read by ntt_bench
END, LOAD, TABLE, ISSUE, WAIT, CHECK, MUL, KILL, FAULT, IDLE, CLEARTAGS, TIMING, POISON, \
    CHECKPOISON, UPSET, XLT_ERR, GUARD = range(17)
# upset targets, as numbered in ntt_bench
U_UOP_Q, U_UOP_CNST, U_Q, U_Q_RES, U_CNST, U_CNST_RES = range(6)
OP_FWD, OP_INV = 0x20, 0x21
ST_CLEAN, ST_RESIDUE, ST_UNCORR, ST_BUSERR, ST_ABORTED, ST_ADDR, ST_TWIDDLE = range(7)
OPND_SRC0, OPND_DST, OPND_SCRATCH = 0, 3, 4


def bitrev(x, bits):
    return int(format(x, f"0{bits}b")[::-1], 2) if bits else 0


def find_primes(count, top=1 << 31, step_log=17):
    """Primes below top with q = 1 mod 2^step_log, largest first."""
    primes = []
    k = (top - 1) >> step_log
    while len(primes) < count:
        q = (k << step_log) + 1
        if q > (1 << 20) and galois.is_prime(q):
            primes.append(q)
        k -= 1
    return primes


@functools.lru_cache(maxsize=None)
def psi_for(q, n):
    generator = int(galois.primitive_root(q))
    return pow(generator, (q - 1) >> (n + 1), q)


def mulmod(a, b, q):
    return (a.astype(np.int64) * b.astype(np.int64)) % q


def dft(x, q, omega):
    """Cyclic DFT in natural order by recursive radix-2 decimation in time."""
    size = len(x)
    if size == 1:
        return x.copy()
    even = dft(x[0::2], q, omega * omega % q)
    odd = dft(x[1::2], q, omega * omega % q)
    powers = np.array([pow(omega, k, q) for k in range(size // 2)], dtype=np.int64)
    odd = mulmod(odd, powers, q)
    return np.concatenate(((even + odd) % q, (even - odd) % q))


def ntt_ref(a, q, n):
    """Index j holds a(psi^(2 bitrev(j) + 1)).

    A plain DFT of the psi-weighted input, read out in bit-reversed order, so it shares nothing
    with the unit's constant-geometry passes.
    """
    size = 1 << n
    psi = psi_for(q, n)
    weights = np.array([pow(psi, i, q) for i in range(size)], dtype=np.int64)
    spectrum = dft(mulmod(np.asarray(a, dtype=np.int64), weights, q), q, psi * psi % q)
    order = np.array([bitrev(j, n) for j in range(size)])
    return spectrum[order]


def intt_ref(values, q, n):
    size = 1 << n
    psi = psi_for(q, n)
    psi_inv = pow(psi, -1, q)
    order = np.array([bitrev(j, n) for j in range(size)])
    natural = np.empty(size, dtype=np.int64)
    natural[order] = np.asarray(values, dtype=np.int64)
    coeffs = dft(natural, q, pow(psi_inv * psi_inv % q, 1, q))
    weights = np.array([pow(psi_inv, i, q) * pow(size, -1, q) % q for i in range(size)],
                       dtype=np.int64)
    return mulmod(coeffs, weights, q)


def check_ref(a, values, q, n, points=6, rng=None):
    """Spot-check the reference against direct evaluation."""
    rng = rng or np.random.default_rng(1)
    psi = psi_for(q, n)
    for j in rng.integers(0, 1 << n, points):
        x = pow(psi, 2 * bitrev(int(j), n) + 1, q)
        direct = 0
        for coeff in reversed([int(c) for c in a]):
            direct = (direct * x + coeff) % q
        assert direct == int(values[j]), "reference NTT disagrees with direct evaluation"


def negacyclic_kronecker(a, b, q):
    """Negacyclic product by one multiplication of Python integers.

    Each polynomial is packed into an integer with 80-bit coefficient slots, wide enough for every
    coefficient of the linear product (below N q^2 < 2^78), so the integer product holds the linear
    product's coefficients side by side. Nothing here shares code with the transforms.
    """
    size = len(a)
    width = 10

    def pack(values):
        slots = np.zeros((size, width), dtype=np.uint8)
        slots[:, :8] = np.asarray(values, dtype="<u8").view(np.uint8).reshape(size, 8)
        return int.from_bytes(slots.tobytes(), "little")

    linear = pack(a) * pack(b)
    slots = np.frombuffer(linear.to_bytes(2 * size * width, "little"), dtype=np.uint8)
    slots = slots.reshape(2 * size, width)
    words = [int.from_bytes(slot.tobytes(), "little") for slot in slots]
    return np.array([(words[i] - words[i + size]) % q for i in range(size)], dtype=np.int64)


def negacyclic(a, b, q):
    size = len(a)
    acc = np.zeros(2 * size, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    for i, coeff in enumerate(np.asarray(a, dtype=np.int64)):
        acc[i:i + size] = (acc[i:i + size] + coeff * b % q) % q
    return (acc[:size] - acc[size:]) % q


# ---------------------------------------------------------------------------------------------
# Twiddle table, as the specification lays it out
# ---------------------------------------------------------------------------------------------

def passes(n):
    count = (n + 1) // 2
    return [(not (n % 2 == 1 and k == count - 1), n - 1 if (n % 2 == 1 and k == count - 1)
             else 2 * k) for k in range(count)]


def layout(n, lane_log):
    plan = passes(n)
    lane_base = {}
    cursor = 1
    for _, stage in plan:
        cls = min(stage, lane_log)
        if cls not in lane_base:
            lane_base[cls] = cursor
            cursor += 2 * max(1, (1 << cls) // 16)
    descs = []
    for radix4, stage in plan:
        cls = min(stage, lane_log)
        records = 1 << max(0, stage - lane_log)
        descs.append(dict(radix4=radix4, stage=stage, cls=cls, lane=lane_base[cls],
                          words=max(16, 1 << cls), row=cursor, records=records))
        cursor += max(1, records // 8)
    return descs, cursor


def table(q, n, lane_log, inverse):
    size = 1 << n
    psi = psi_for(q, n)
    root = pow(psi, -1, q) if inverse else psi

    def mont(exponent):
        return pow(root, exponent % (2 * size), q) * MONT % q

    descs, beats = layout(n, lane_log)
    words = np.zeros((beats, 16), dtype=np.int64)
    words[0][0] = mont(size // 2)
    for d in descs:
        vector_beats = d["words"] // 16
        for j in range(d["words"]):
            e = bitrev(j % (1 << d["cls"]), n)
            words[d["lane"] + j // 16][j % 16] = mont(e)
            words[d["lane"] + vector_beats + j // 16][j % 16] = mont(e // 2)
        for h in range(d["records"]):
            e = bitrev(h << lane_log, n)
            beat, slot = d["row"] + h // 8, 2 * (h % 8)
            words[beat][slot] = mont((1 << (n - 1 - d["stage"])) + e)
            if d["radix4"]:
                words[beat][slot + 1] = mont((1 << (n - 2 - d["stage"])) + e // 2)
    return words


# ---------------------------------------------------------------------------------------------
# Case writer
# ---------------------------------------------------------------------------------------------

class Cases:
    def __init__(self, outdir, lanes, seed, name="script"):
        self.outdir = outdir
        self.name = name
        self.lanes = lanes
        self.lane_log = lanes.bit_length() - 1
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.files = 0
        self.tables = {}
        self.next_page = 0
        self.next_tag = 0

    def pages(self, n, limbs=1):
        count = max(1, (1 << n) // (4 * self.lanes)) * limbs
        base = self.next_page
        self.next_page += count
        assert self.next_page <= MODEL_PAGES, "model scratchpad is full"
        return base

    def reset_pages(self):
        self.next_page = 0

    def tag(self):
        self.next_tag = (self.next_tag + 1) % 32
        return self.next_tag

    def data(self, values):
        ident = self.files
        self.files += 1
        with open(os.path.join(self.outdir, f"{self.name}_d{ident}.hex"), "w") as f:
            f.write("".join(f"{int(v):08x}\n" for v in values))
        return ident

    def emit(self, *fields):
        self.lines.append(" ".join(str(int(x)) for x in fields))

    def table_id(self, q, n, inverse):
        key = (q, n, inverse)
        if key not in self.tables:
            ident = len(self.tables)
            words = table(q, n, self.lane_log, inverse)
            with open(os.path.join(self.outdir, f"{self.name}_t{ident}.hex"), "w") as f:
                f.write("".join(f"{int(w):08x}\n" for w in words.flatten()))
            self.tables[key] = ident
            self.emit(TABLE, ident, len(words))
        return self.tables[key]

    def npages(self, n):
        return max(1, (1 << n) // (4 * self.lanes))

    def load(self, values, base, n):
        self.emit(LOAD, self.data(values), base, self.npages(n))

    def check(self, values, base, n):
        self.emit(CHECK, self.data(values), base, self.npages(n))

    def issue(self, inverse, q, n, src, dst, scr, cnt=0, ctx=1, tag=None, retry=0):
        tag = self.tag() if tag is None else tag
        qinv = (-pow(q, -1, MONT)) % MONT
        cnst = pow(1 << n, -1, q) * MONT % q if inverse else 0
        ident = self.table_id(q, n, inverse)
        self.emit(ISSUE, OP_INV if inverse else OP_FWD, n, cnt, ctx, tag, q, qinv, cnst, ident,
                  src, dst, scr, self.npages(n), retry)
        return tag

    def wait(self, tag, status=ST_CLEAN):
        self.emit(WAIT, tag, status)

    def random_poly(self, q, n):
        return self.rng.integers(0, q, 1 << n, dtype=np.int64)

    def finish(self):
        self.emit(END)
        with open(os.path.join(self.outdir, f"{self.name}.txt"), "w") as f:
            f.write("\n".join(self.lines) + "\n")


def forward_case(cases, q, n, check_points=True):
    a = cases.random_poly(q, n)
    expect = ntt_ref(a, q, n)
    if check_points:
        check_ref(a, expect, q, n)
    src, dst, scr = cases.pages(n), cases.pages(n), cases.pages(n)
    cases.load(a, src, n)
    cases.wait(cases.issue(False, q, n, src, dst, scr))
    cases.check(expect, dst, n)
    return a, dst


def inverse_case(cases, q, n):
    values = cases.random_poly(q, n)
    expect = intt_ref(values, q, n)
    assert np.array_equal(ntt_ref(expect, q, n), values), "reference round trip failed"
    src, dst, scr = cases.pages(n), cases.pages(n), cases.pages(n)
    cases.load(values, src, n)
    cases.wait(cases.issue(True, q, n, src, dst, scr))
    cases.check(expect, dst, n)


def round_trip_case(cases, q, n):
    a = cases.random_poly(q, n)
    src, mid, back, scr = cases.pages(n), cases.pages(n), cases.pages(n), cases.pages(n)
    cases.load(a, src, n)
    cases.wait(cases.issue(False, q, n, src, mid, scr))
    cases.wait(cases.issue(True, q, n, mid, back, scr))
    cases.check(a, back, n)


def product_case(cases, q, n):
    a, b = cases.random_poly(q, n), cases.random_poly(q, n)
    expect = negacyclic(a, b, q)
    src_a, src_b = cases.pages(n), cases.pages(n)
    eval_a, eval_b, eval_c = cases.pages(n), cases.pages(n), cases.pages(n)
    out, scr = cases.pages(n), cases.pages(n)
    cases.load(a, src_a, n)
    cases.load(b, src_b, n)
    cases.wait(cases.issue(False, q, n, src_a, eval_a, scr))
    cases.wait(cases.issue(False, q, n, src_b, eval_b, scr))
    cases.emit(MUL, q, eval_a, eval_b, eval_c, cases.npages(n))
    cases.wait(cases.issue(True, q, n, eval_c, out, scr))
    cases.check(expect, out, n)


def batch_case(cases, q, n, limbs):
    inputs = [cases.random_poly(q, n) for _ in range(limbs)]
    src, dst, scr = cases.pages(n, limbs), cases.pages(n, limbs), cases.pages(n, limbs)
    step = cases.npages(n)
    for k, a in enumerate(inputs):
        cases.load(a, src + k * step, n)
    cases.wait(cases.issue(False, q, n, src, dst, scr, cnt=limbs - 1))
    for k, a in enumerate(inputs):
        cases.check(ntt_ref(a, q, n), dst + k * step, n)


def translation_error_case(cases, q, n, opnd, index, cnt=0, next_q=None, next_inverse=False):
    """The index-th translation of one operand is answered with an error part way through.

    The failed block comes back as page 0, which holds another context's limb. The operation must
    touch no page outside its good answers and end with ST_UNCORR, and the operation queued behind
    it, of another context, must give the reference result.
    """
    cases.reset_pages()
    limbs = cnt + 1
    victim = cases.random_poly(q, n)
    victim_base = cases.pages(n)
    assert victim_base == 0
    inputs = [cases.random_poly(q, n) for _ in range(limbs)]
    pa = [cases.pages(n, limbs) for _ in range(3)]
    next_q = next_q or q
    b = cases.random_poly(next_q, n)
    pb = [cases.pages(n) for _ in range(3)]
    step = cases.npages(n)
    cases.load(victim, victim_base, n)
    for k, a in enumerate(inputs):
        cases.load(a, pa[0] + k * step, n)
    cases.load(b, pb[0], n)
    cases.table_id(q, n, False)
    cases.table_id(next_q, n, next_inverse)

    cases.emit(GUARD, 1)
    failing = cases.tag()
    cases.emit(XLT_ERR, failing, opnd, index)
    cases.issue(False, q, n, pa[0], pa[1], pa[2], cnt=cnt, ctx=1, tag=failing)
    following = cases.issue(next_inverse, next_q, n, pb[0], pb[1], pb[2], ctx=2)
    cases.wait(failing, ST_UNCORR)
    cases.wait(following)
    cases.emit(GUARD, 0)

    cases.check(victim, victim_base, n)
    for k, a in enumerate(inputs):
        cases.check(a, pa[0] + k * step, n)
    expect = intt_ref(b, next_q, n) if next_inverse else ntt_ref(b, next_q, n)
    cases.check(expect, pb[1], n)


def main_short(outdir):
    """The few cases that Icarus can afford: both directions, a kill and two retries."""
    cases = Cases(outdir, 16, seed=11, name="short")
    q = find_primes(1)[0]
    forward_case(cases, q, 10)
    round_trip_case(cases, q, 11)
    cases.reset_pages()
    n = 10
    c = cases.random_poly(q, n)
    pc = [cases.pages(n) for _ in range(3)]
    pd = [cases.pages(n) for _ in range(3)]
    cases.load(c, pc[0], n)
    t1 = cases.issue(False, q, n, pc[0], pc[1], pc[2], ctx=5)
    cases.emit(KILL, 5, 200)
    cases.wait(t1, ST_ABORTED)
    cases.load(c, pd[0], n)
    cases.emit(FAULT, 1, 150)
    t = cases.issue(False, q, n, pd[0], pd[1], pd[2])
    cases.wait(t, ST_RESIDUE)
    cases.wait(cases.issue(False, q, n, pd[0], pd[1], pd[2], tag=t, retry=1))
    cases.check(ntt_ref(c, q, n), pd[1], n)
    twiddle_retry_case(cases, q, n, pd, c, read=3)
    translation_error_case(cases, q, 10, OPND_SCRATCH, 3)
    cases.finish()


def twiddle_retry_case(cases, q, n, pages, a, read):
    """An uncorrectable twiddle beat ends the transform with its own status, and the reissue reads
    a refilled slot."""
    cases.emit(FAULT, 2, read)
    t = cases.issue(False, q, n, pages[0], pages[1], pages[2])
    cases.wait(t, ST_TWIDDLE)
    cases.wait(cases.issue(False, q, n, pages[0], pages[1], pages[2], tag=t, retry=1))
    cases.check(ntt_ref(a, q, n), pages[1], n)


def main_small(outdir):
    """Functional suite at 16 lanes: small degrees, batches, queueing, kill and fault cases."""
    cases = Cases(outdir, 16, seed=7)
    primes = find_primes(3)
    small = find_primes(1, top=1 << 24)[0]
    degrees = [10, 11, 12]
    for i, n in enumerate(degrees):
        cases.reset_pages()
        q = primes[i % len(primes)]
        forward_case(cases, q, n)
        inverse_case(cases, q, n)
        round_trip_case(cases, q, n)
        product_case(cases, small if n == 11 else q, n)

    # batch of four limbs, interleaved passes
    cases.reset_pages()
    batch_case(cases, primes[1], 10, 4)

    # queued operation behind a running one, different degrees and primes
    cases.reset_pages()
    a, b = cases.random_poly(primes[0], 12), cases.random_poly(primes[2], 10)
    pa = [cases.pages(12) for _ in range(3)]
    pb = [cases.pages(10) for _ in range(3)]
    cases.load(a, pa[0], 12)
    cases.load(b, pb[0], 10)
    ta = cases.issue(False, primes[0], 12, pa[0], pa[1], pa[2], ctx=2)
    tb = cases.issue(True, primes[2], 10, pb[0], pb[1], pb[2], ctx=3)
    cases.wait(ta)
    cases.wait(tb)
    cases.check(ntt_ref(a, primes[0], 12), pa[1], 12)
    cases.check(intt_ref(b, primes[2], 10), pb[1], 10)

    # kill of the running operation's context drops its queued one too; another context runs on
    cases.reset_pages()
    n = 12
    c = cases.random_poly(primes[0], n)
    pc = [cases.pages(n) for _ in range(3)]
    pd = [cases.pages(n) for _ in range(3)]
    pe = [cases.pages(n) for _ in range(3)]
    cases.load(c, pc[0], n)
    cases.load(c, pd[0], n)
    cases.load(c, pe[0], n)
    t1 = cases.issue(False, primes[0], n, pc[0], pc[1], pc[2], ctx=5)
    t2 = cases.issue(False, primes[0], n, pd[0], pd[1], pd[2], ctx=5)
    cases.emit(KILL, 5, 300)
    cases.wait(t1, ST_ABORTED)
    cases.wait(t2, ST_ABORTED)
    t3 = cases.issue(False, primes[0], n, pe[0], pe[1], pe[2], ctx=6)
    cases.wait(t3)
    cases.check(ntt_ref(c, primes[0], n), pe[1], n)

    # forced residue failure, then the reissue into the same pages
    cases.reset_pages()
    n = 11
    d = cases.random_poly(primes[1], n)
    pf = [cases.pages(n) for _ in range(3)]
    cases.load(d, pf[0], n)
    cases.emit(FAULT, 1, 150)
    t = cases.issue(False, primes[1], n, pf[0], pf[1], pf[2])
    cases.wait(t, ST_RESIDUE)
    cases.wait(cases.issue(False, primes[1], n, pf[0], pf[1], pf[2], tag=t, retry=1))
    cases.check(ntt_ref(d, primes[1], n), pf[1], n)

    # upsets of the constants: a field flipped after its residue was formed stands for an upset
    # between the expander and the unit, and the slot registers are flipped while rows stream
    upsets = [(U_UOP_Q, 30), (U_UOP_Q, 0), (U_Q, 30), (U_Q, 3), (U_Q_RES, 6), (U_Q_RES, 0),
              (U_UOP_CNST, 17), (U_CNST, 30), (U_CNST, 0), (U_CNST_RES, 6), (U_CNST_RES, 1)]
    values = intt_ref(d, primes[1], n)
    for target, bit in upsets:
        inverse = target in (U_UOP_CNST, U_CNST, U_CNST_RES)
        expect = values if inverse else ntt_ref(d, primes[1], n)
        in_flight = target not in (U_UOP_Q, U_UOP_CNST)
        if not in_flight:
            cases.emit(UPSET, target, bit, 0)
        t = cases.issue(inverse, primes[1], n, pf[0], pf[1], pf[2])
        if in_flight:
            cases.emit(UPSET, target, bit, 100)
        cases.wait(t, ST_RESIDUE)
        cases.wait(cases.issue(inverse, primes[1], n, pf[0], pf[1], pf[2], tag=t, retry=1))
        cases.check(expect, pf[1], n)

    # a twiddle word upset after the streamer formed its residue, in a lane-vector beat and in a
    # row-factor beat
    for read in (3, 40):
        cases.emit(FAULT, 5, read)
        t = cases.issue(False, primes[1], n, pf[0], pf[1], pf[2])
        cases.wait(t, ST_RESIDUE)
        cases.wait(cases.issue(False, primes[1], n, pf[0], pf[1], pf[2], tag=t, retry=1))
        cases.check(ntt_ref(d, primes[1], n), pf[1], n)

    # uncorrectable twiddle beat, then its reissue; error fill; write-port recheck failure
    twiddle_retry_case(cases, primes[1], n, pf, d, read=40)
    cases.emit(FAULT, 2, 40)
    cases.wait(cases.issue(True, primes[1], n, pf[1], pf[0], pf[2]), ST_TWIDDLE)
    cases.emit(CLEARTAGS)
    cases.emit(FAULT, 3, 0)
    cases.wait(cases.issue(True, primes[1], n, pf[1], pf[0], pf[2]), ST_BUSERR)
    cases.emit(FAULT, 4, 20)
    cases.wait(cases.issue(True, primes[1], n, pf[1], pf[0], pf[2]), ST_RESIDUE)

    # a poisoned input word poisons the result and the completion
    cases.emit(POISON, pf[1], 2, 3)
    cases.wait(cases.issue(True, primes[1], n, pf[1], pf[0], pf[2]), ST_UNCORR)
    cases.emit(CHECKPOISON, pf[0], cases.npages(n), 1)

    # translation errors on a source, a destination and a scratch block, early and late
    points = [(12, OPND_SRC0, 0, 0), (10, OPND_SRC0, 2, 1), (12, OPND_SCRATCH, 0, 0),
              (12, OPND_DST, 0, 0), (11, OPND_SCRATCH, 13, 0), (12, OPND_DST, 20, 0),
              (12, OPND_SCRATCH, 30, 0), (12, OPND_DST, 36, 0)]
    for i, (n, opnd, index, cnt) in enumerate(points):
        translation_error_case(cases, primes[0], n, opnd, index, cnt=cnt, next_q=primes[2],
                               next_inverse=(i % 2 == 1))
    cases.finish()


def largest_case(cases, q):
    """Round trip and product at 65,536 points in the two limbs that 2,048 pages hold at 16 lanes.

    Every transform writes its result over its source, with the other limb as scratch. This is
    safe only because the transform has an even number of passes, so pass 0 writes the scratch
    limb and the first write to the destination comes after the last read of pass 0.
    """
    n = 16
    cases.reset_pages()
    work, scr = cases.pages(n), cases.pages(n)
    a, b = cases.random_poly(q, n), cases.random_poly(q, n)
    a_eval, b_eval = ntt_ref(a, q, n), ntt_ref(b, q, n)
    check_ref(a, a_eval, q, n, points=3, rng=cases.rng)

    # round trip
    cases.load(a, work, n)
    cases.wait(cases.issue(False, q, n, work, work, scr))
    cases.check(a_eval, work, n)
    cases.wait(cases.issue(True, q, n, work, work, scr))
    cases.check(a, work, n)

    # product against the Kronecker product
    # The transform of a was checked word for word above, so it is loaded back beside that of b,
    # because the two limbs cannot hold both transforms and a scratch limb.
    cases.load(b, work, n)
    cases.wait(cases.issue(False, q, n, work, work, scr))
    cases.check(b_eval, work, n)
    cases.load(a_eval, scr, n)
    cases.emit(MUL, q, work, scr, work, cases.npages(n))
    cases.wait(cases.issue(True, q, n, work, work, scr))
    cases.check(negacyclic_kronecker(a, b, q), work, n)


def main_large(outdir):
    """Larger degrees at 16 lanes: 8,192 to 32,768 points with separate limbs, 65,536 in place."""
    cases = Cases(outdir, 16, seed=13)
    primes = find_primes(2)
    for i, n in enumerate([13, 14, 15]):
        q = primes[i % 2]
        cases.reset_pages()
        forward_case(cases, q, n, check_points=(n < 15))
        cases.reset_pages()
        inverse_case(cases, q, n)
        cases.reset_pages()
        round_trip_case(cases, q, n)
        if n < 15:
            cases.reset_pages()
            product_case(cases, q, n)
    largest_case(cases, primes[1])
    cases.finish()


def main_target(outdir, limit=4800):
    """Full-size 65,536-point forward transform, cold and with its table already in a slot."""
    cases = Cases(outdir, 256, seed=17)
    q = find_primes(1)[0]
    n = 16
    a = cases.random_poly(q, n)
    expect = ntt_ref(a, q, n)
    src, dst, again, scr = cases.pages(n), cases.pages(n), cases.pages(n), cases.pages(n)
    cases.load(a, src, n)
    cases.table_id(q, n, False)
    cases.emit(CLEARTAGS)
    cold = cases.issue(False, q, n, src, dst, scr)
    cases.wait(cold)
    cases.emit(TIMING, cold, 0, limit)
    warm = cases.issue(False, q, n, src, again, scr)
    cases.wait(warm)
    cases.emit(TIMING, warm, 1, limit)
    cases.check(expect, dst, n)
    cases.check(expect, again, n)
    back = cases.pages(n)
    cases.wait(cases.issue(True, q, n, dst, back, scr))
    cases.check(a, back, n)
    cases.finish()


if __name__ == "__main__":
    main_small(sys.argv[1])
    main_short(sys.argv[1])
