#!/usr/bin/env python3
import os
import sys
import tempfile
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lmfmodel as m  # noqa: E402

SEED = 20260101
rng = np.random.default_rng(SEED)
failures = []


def check(name, condition):
    if not condition:
        failures.append(name)
        print(f"  fail {name}")


def random_poly(n, q):
    values = rng.integers(0, q, size=n, dtype=np.uint64)
    values[:2] = (0, q - 1)
    return values


def is_prime_by_division(value):
    return value > 1 and all(value % d for d in range(2, int(value ** 0.5) + 1))


def same(a, b):
    return np.array_equal(np.asarray(a, dtype=np.uint64), np.asarray(b, dtype=np.uint64))


# PRIMES AND ROOTS

def test_primes():
    for n in (1024, 65536):
        for bits in (24, 30, 31):
            found = m.ntt_primes(bits, n, count=2)
            for q in found:
                m.check_parameters(q, n)
                check(f"prime {q} bits", q.bit_length() == bits)
                psi = m.primitive_root_2n(q, n)
                check(f"root {psi} mod {q}", m.is_primitive_root(psi, 2 * n, q))
    q = m.ntt_primes(31, 1024)[0]
    skipped = range(q + 2048, 1 << 31, 2048)
    check("largest 31-bit prime for N=1024", is_prime_by_division(q)
          and not any(is_prime_by_division(c) for c in skipped))


# WORD ARITHMETIC

def test_arith():
    for q in (m.ntt_primes(31, 1024)[0], m.ntt_primes(21, 1024)[0]):
        a = random_poly(4096, q)
        b = random_poly(4096, q)
        check("mont_mul against REDC", same(m.mont_mul(a, b, q), m.redc(a, b, q)))
        check("mont_mul definition",
              all(int(x) * int(y) % q == int(z) * (1 << 32) % q
                  for x, y, z in zip(a[:64], b[:64], m.mont_mul(a[:64], b[:64], q))))
        check("Montgomery round trip", same(m.from_mont(m.to_mont(a, q), q), a))
        check("scalar in Montgomery form",
              same(m.scalar_mul(a, m.to_mont(12345, q), q), m.mod_mul(a, 12345, q)))
        check("add and sub", same(m.mod_sub(m.mod_add(a, b, q), b, q), a))
        check("neg", same(m.mod_add(a, m.mod_neg(a, q), q), np.zeros_like(a)))
        check("outputs canonical", int(m.mul_acc(a, a, b, q).max()) < q)
        check("residue 127", same(m.res127(a), [int(x) % 127 for x in a]))


# TRANSFORMS

def test_round_trip():
    n = 1024
    while n <= m.MAX_DEGREE:
        q = m.ntt_primes(31, n)[0]
        psi = m.primitive_root_2n(q, n)
        a = random_poly(n, q)
        check(f"NTT round trip N={n}", same(m.intt(m.ntt(a, q, psi), q, psi), a))
        n *= 2


def test_direct():
    for n, bits in ((16, 21), (1024, 31)):
        q = m.ntt_primes(bits, n)[0]
        psi = m.primitive_root_2n(q, n)
        a = random_poly(n, q)
        check(f"NTT against direct evaluation N={n}", same(m.ntt(a, q, psi), m.ntt_direct(a, q, psi)))
    impulse = np.zeros(1024, dtype=np.uint64)
    impulse[1] = 1
    exponents = m.eval_exponents(1024)
    check("slot j holds a(psi^(2 bitrev(j) + 1))",
          same(m.ntt(impulse, q, psi), [pow(psi, int(e), q) for e in exponents]))


def test_products():
    for n in (1024, 2048):
        for bits in (30, 31):
            q = m.ntt_primes(bits, n)[0]
            psi = m.primitive_root_2n(q, n)
            a = random_poly(n, q)
            b = random_poly(n, q)
            check(f"NTT product N={n} q={q}",
                  same(m.negacyclic_mul_ntt(a, b, q, psi), m.negacyclic_mul_schoolbook(a, b, q)))


def test_schoolbook_by_definition():
    n = 64
    q = m.ntt_primes(31, n)[0]
    a = random_poly(n, q)
    b = random_poly(n, q)
    expected = [0] * n
    for i in range(n):
        for j in range(n):
            sign = -1 if i + j >= n else 1
            expected[(i + j) % n] += sign * int(a[i]) * int(b[j])
    check("schoolbook by definition", same(m.negacyclic_mul_schoolbook(a, b, q), [e % q for e in expected]))


# PERMUTATIONS

def test_automorphisms():
    for n in (1024, 4096):
        q = m.ntt_primes(31, n)[0]
        psi = m.primitive_root_2n(q, n)
        a = random_poly(n, q)
        a_eval = m.ntt(a, q, psi)
        for k in (1, 3, 5, 25, n + 1, 2 * n - 1, int(rng.integers(0, n)) * 2 + 1):
            inverse = m.galois_inverse(k, n)
            check(f"coef automorphism {k} then {inverse} N={n}",
                  same(m.automorph_coef(m.automorph_coef(a, k, q), inverse, q), a))
            check(f"eval automorphism {k} then {inverse} N={n}",
                  same(m.automorph_eval(m.automorph_eval(a_eval, k), inverse), a_eval))
            check(f"eval and coef automorphism {k} agree N={n}",
                  same(m.automorph_eval(a_eval, k), m.ntt(m.automorph_coef(a, k, q), q, psi)))
    n = 64
    q = m.ntt_primes(21, n)[0]
    a = random_poly(n, q)
    expected = np.zeros(n, dtype=np.uint64)
    for i in range(n):
        target = i * 5 % (2 * n)
        expected[target % n] = a[i] if target < n else (q - int(a[i])) % q
    check("coef automorphism by the index rule", same(m.automorph_coef(a, 5, q), expected))


def test_monomial():
    n = 1024
    q = m.ntt_primes(30, n)[0]
    a = random_poly(n, q)
    for power in (0, 1, 7, n - 1, n, n + 1, 2 * n - 1, int(rng.integers(0, 2 * n))):
        monomial = np.zeros(n, dtype=np.uint64)
        monomial[power % n] = 1 if power < n else q - 1
        product = m.negacyclic_mul_schoolbook(monomial, a, q)
        check(f"monomial X^{power}", same(m.monomial_mul(a, power, q), product))
        monomial[0] = (int(monomial[0]) + q - 1) % q
        check(f"monomial X^{power} - 1",
              same(m.monomial_mul(a, power, q, subtract_source=True),
                   m.negacyclic_mul_schoolbook(monomial, a, q)))


def test_extraction():
    n = 1024
    q = m.ntt_primes(31, n)[0]
    secret = rng.integers(0, 2, size=n, dtype=np.uint64)
    a = random_poly(n, q)
    b = random_poly(n, q)
    phase = m.mod_sub(b, m.negacyclic_mul_schoolbook(a, secret, q), q)
    indices = [0, 1, n // 2, n - 1, int(rng.integers(0, n))]
    masks, bodies = m.extract_lwe_many(a, b, indices, q)
    for row, index in enumerate(indices):
        lwe_phase = (int(bodies[row]) - int(masks[row] @ secret)) % q
        check(f"extraction phase at {index}", lwe_phase == int(phase[index]))
    index = 3
    mask, body = m.extract_lwe(a, b, index, q)
    expected = [int(a[index - j]) if j <= index else (q - int(a[n + index - j])) % q for j in range(n)]
    check("extraction mask by the index rule", same(mask, expected) and int(body) == int(b[index]))


# MEMORY IMAGES

def test_image():
    image = m.HostImage(0x4000_0000, 16 * 1024)
    limb = np.arange(1, 1025, dtype=np.uint64) * 0x01010101 % (1 << 32)
    image.write_words(0x4000_1000, limb)
    check("first beat text",
          m.beat_to_hex(image.beats()[64]) == "".join(f"{int(w):08x}" for w in limb[15::-1]))
    with tempfile.TemporaryDirectory() as directory:
        path = os.path.join(directory, "image.hex")
        image.save_hex(path)
        copy = m.HostImage(0x4000_0000, 16 * 1024)
        copy.load_hex(path)
        check("hex round trip", np.array_equal(copy.words, image.words))
        with open(path) as handle:
            check("hex starts at beat 64", handle.readline().strip() == "@40")
    check("limb rows", m.limb_rows(limb).shape == (4, 256) and m.limb_pages(limb).shape == (1, 4, 256))


def main():
    start = time.time()
    tests = [test_primes, test_arith, test_round_trip, test_direct, test_products,
             test_schoolbook_by_definition, test_automorphisms, test_monomial, test_extraction,
             test_image]
    for test in tests:
        begin = time.time()
        try:
            test()
        except Exception as error:
            failures.append(test.__name__)
            print(f"  fail {test.__name__}: {error!r}")
        print(f"{test.__name__:34s} {time.time() - begin:6.2f} s")
    elapsed = time.time() - start
    if failures:
        print(f"FAIL model selftest: {len(failures)} checks failed in {elapsed:.1f} s")
        return 1
    print(f"PASS model selftest: {len(tests)} groups in {elapsed:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
