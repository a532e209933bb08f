import math

import numpy as np

from .arith import MONT_R
from .poly import negacyclic_mul_ntt

SIGMA = 3.2


# CANONICAL EMBEDDING

def slot_indices(degree):
    """Index k of the odd root zeta^(2k+1) that holds slot t, for zeta = exp(i pi / N)."""
    two_n = 2 * degree
    return np.array([(pow(5, t, two_n) - 1) // 2 for t in range(degree // 2)])


def encode(slots, scale, degree):
    """Integer coefficients of round(scale * m), m(zeta^(5^t)) = slots[t]."""
    values = np.zeros(degree, dtype=complex)
    index = slot_indices(degree)
    values[index] = slots
    values[degree - 1 - index] = np.conj(slots)
    twist = np.exp(-1j * np.pi * np.arange(degree) / degree)
    real = (np.fft.fft(values) / degree * twist).real
    return [int(round(x)) for x in real * scale]


def decode(coefficients, scale, degree):
    twist = np.exp(1j * np.pi * np.arange(degree) / degree)
    values = np.array([float(c) for c in coefficients]) / scale
    return (np.fft.ifft(values * twist) * degree)[slot_indices(degree)]


def canonical_norm(coefficients, degree):
    return float(np.abs(decode(coefficients, 1.0, degree)).max())


# RNS POLYNOMIALS

def reduce(coefficients, q):
    return np.array([c % q for c in coefficients], dtype=np.uint64)


def crt(limbs, primes):
    """Integers in [0, Q) from residue limbs, one per prime."""
    modulus = math.prod(primes)
    total = [0] * len(limbs[0])
    for limb, q in zip(limbs, primes):
        weight = modulus // q * pow(modulus // q, -1, q)
        for j, value in enumerate(limb):
            total[j] += int(value) * weight
    return [value % modulus for value in total]


def centred(values, modulus):
    return [v - modulus if v > modulus // 2 else v for v in values]


# KEYS AND ENCRYPTION

def secret_key(rng, degree):
    return [int(x) for x in rng.integers(-1, 2, size=degree)]


def gaussian(rng, degree):
    return [int(x) for x in np.rint(rng.normal(0, SIGMA, size=degree))]


def encrypt(message, secret, primes, roots, rng):
    """(c0, c1) per prime in coefficient form, with c0 + c1 s = message + e."""
    degree = len(secret)
    noise = gaussian(rng, degree)
    plain = [m + e for m, e in zip(message, noise)]
    pairs = []
    for q, psi in zip(primes, roots):
        c1 = rng.integers(0, q, size=degree, dtype=np.uint64)
        product = negacyclic_mul_ntt(c1, reduce(secret, q), q, psi)
        c0 = (reduce(plain, q) + np.uint64(q) - product) % np.uint64(q)
        pairs.append((c0, c1))
    return pairs


def phase(pairs, secret, primes, roots):
    """c0 + c1 s as centred integers modulo the product of the primes."""
    limbs = []
    for (c0, c1), q, psi in zip(pairs, primes, roots):
        limbs.append((c0 + negacyclic_mul_ntt(c1, reduce(secret, q), q, psi)) % np.uint64(q))
    return centred(crt(limbs, primes), math.prod(primes))


# RESCALING AND LIFTING

def rescale_exact(pairs, primes):
    """round(c / q_last) of every coefficient, as residues of the remaining primes."""
    last = primes[-1]
    result = [[], []]
    for poly in range(2):
        values = crt([pair[poly] for pair in pairs], primes)
        quotients = [(v + last // 2) // last for v in values]
        result[poly] = [reduce(quotients, q) for q in primes[:-1]]
    return [(result[0][i], result[1][i]) for i in range(len(primes) - 1)]


def lift_exact(pair, q0, primes):
    """Centred lift of a pair modulo q0 into every prime."""
    lifted = [centred([int(x) for x in limb], q0) for limb in pair]
    return [(reduce(lifted[0], q), reduce(lifted[1], q)) for q in primes]


def rescale_key(primes):
    """Rows of -h * 2^32 and q_last^-1 for every remaining prime, h = floor(q_last / 2)."""
    last = primes[-1]
    half = last // 2
    return half, [((-half * MONT_R) % q, pow(last, -1, q)) for q in primes[:-1]]


def raise_key(q0, primes):
    half = q0 // 2
    return half, [(-half * MONT_R) % q for q in primes]


# ERROR BOUNDS

def fresh_bound(degree, weight):
    """Canonical-norm bound of fresh encryption noise, after Cheon, Kim, Kim and Song (2017)."""
    return (8 * math.sqrt(2) * SIGMA * degree + 6 * SIGMA * math.sqrt(degree)
            + 16 * SIGMA * math.sqrt(weight * degree))


def rescale_bound(degree, weight):
    return math.sqrt(degree / 3) * (3 + 8 * math.sqrt(weight))


# KEY SWITCHING

KEY_DIGIT_ROWS = 7


def switching_key(new_secret, secret, primes, roots, rng, factor=1):
    """Key rows of digit j for prime t, (k0, k1) in coefficient form, with
    k0 + k1 s = factor P g_j s' + e over every prime, P the last prime and g_j the CRT weight of
    q_j."""
    degree = len(secret)
    special = primes[-1]
    modulus = math.prod(primes[:-1])
    rows = []
    for j, q_j in enumerate(primes[:-1]):
        partial = modulus // q_j
        weight = factor * special * partial * pow(partial, -1, q_j)
        noise = gaussian(rng, degree)
        row = []
        for q, psi in zip(primes, roots):
            k1 = rng.integers(0, q, size=degree, dtype=np.uint64)
            product = negacyclic_mul_ntt(k1, reduce(secret, q), q, psi)
            target = reduce(new_secret, q) * np.uint64(weight % q) % np.uint64(q)
            k0 = (reduce(noise, q) + target + np.uint64(q) - product) % np.uint64(q)
            row.append((k0, k1))
        rows.append(row)
    return rows


def tensor_constants(primes):
    """P 2^64 mod q_i for every prime of Q, then two zero words for P."""
    special = primes[-1]
    return [special * MONT_R * MONT_R % q for q in primes[:-1]] + [0, 0]


def start_constants(primes):
    """P 2^32 mod q_i for every prime of Q, then two zero words for P."""
    special = primes[-1]
    return [special * MONT_R % q for q in primes[:-1]] + [0, 0]


def automorph(coefficients, k, degree):
    """a(X^k) in Z[X]/(X^N + 1)."""
    result = [0] * degree
    for i, a in enumerate(coefficients):
        power = i * k % (2 * degree)
        if power < degree:
            result[power] += a
        else:
            result[power - degree] -= a
    return result


def square(secret, degree):
    """s^2 in Z[X]/(X^N + 1)."""
    result = [0] * degree
    for i, a in enumerate(secret):
        if a:
            for k, b in enumerate(secret):
                if b:
                    if i + k < degree:
                        result[i + k] += a * b
                    else:
                        result[i + k - degree] -= a * b
    return result
