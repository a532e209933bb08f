from functools import lru_cache

import numpy as np

from .arith import to_mont, words


def log2_exact(n):
    bits = n.bit_length() - 1
    if n <= 0 or 1 << bits != n:
        raise ValueError(f"{n} is not a power of two")
    return bits


def bitrev_indices(n):
    bits = log2_exact(n)
    index = np.arange(n, dtype=np.int64)
    result = np.zeros(n, dtype=np.int64)
    for bit in range(bits):
        result |= ((index >> bit) & 1) << (bits - 1 - bit)
    return result


def powers(base, count, q):
    result = np.ones(count, dtype=np.uint64)
    filled = 1
    step = base % q
    while filled < count:
        take = min(filled, count - filled)
        result[filled:filled + take] = result[:take] * np.uint64(step) % np.uint64(q)
        filled += take
        step = step * step % q
    return result


@lru_cache(maxsize=32)
def _tables(q, n, psi):
    if pow(psi, n, q) != q - 1:
        raise ValueError(f"{psi} is not a primitive {2 * n}-th root of unity mod {q}")
    order = bitrev_indices(n)
    psi_rev = powers(psi, n, q)[order]
    psi_inv_rev = powers(pow(psi, -1, q), n, q)[order]
    psi_rev.flags.writeable = False
    psi_inv_rev.flags.writeable = False
    return psi_rev, psi_inv_rev, pow(n, -1, q)


def eval_exponents(n):
    """Exponent e_j of psi at which slot j of evaluation form is taken."""
    return 2 * bitrev_indices(n) + 1


# TRANSFORMS

def ntt(coefficients, q, psi):
    x = words(coefficients) % np.uint64(q)
    n = x.size
    psi_rev, _, _ = _tables(q, n, psi)
    qq = np.uint64(q)
    groups = 1
    while groups < n:
        half = n // (2 * groups)
        x = x.reshape(groups, 2 * half)
        upper = x[:, :half]
        lower = x[:, half:] * psi_rev[groups:2 * groups, None] % qq
        x = np.concatenate(((upper + lower) % qq, (upper + qq - lower) % qq), axis=1)
        groups *= 2
    return x.reshape(n)


def intt(values, q, psi):
    x = words(values) % np.uint64(q)
    n = x.size
    _, psi_inv_rev, n_inv = _tables(q, n, psi)
    qq = np.uint64(q)
    groups = n // 2
    while groups >= 1:
        half = n // (2 * groups)
        x = x.reshape(groups, 2 * half)
        upper = x[:, :half]
        lower = x[:, half:]
        difference = (upper + qq - lower) % qq * psi_inv_rev[groups:2 * groups, None] % qq
        x = np.concatenate(((upper + lower) % qq, difference), axis=1)
        groups //= 2
    return x.reshape(n) * np.uint64(n_inv) % qq


def ntt_direct(coefficients, q, psi, block=256):
    """Evaluation form by direct evaluation at every odd power of psi, O(N^2)."""
    a = words(coefficients) % np.uint64(q)
    n = a.size
    table = powers(psi, 2 * n, q)
    exponents = eval_exponents(n)
    column = np.arange(n, dtype=np.int64)
    result = np.empty(n, dtype=np.uint64)
    for start in range(0, n, block):
        rows = np.outer(exponents[start:start + block], column) % (2 * n)
        terms = table[rows] * a[None, :] % np.uint64(q)
        result[start:start + block] = terms.sum(axis=1) % np.uint64(q)
    return result


def twiddle_table(q, n, psi):
    """Forward twiddles psi^bitrev(i) and inverse twiddles, both in Montgomery form."""
    psi_rev, psi_inv_rev, n_inv = _tables(q, n, psi)
    return to_mont(psi_rev, q), to_mont(psi_inv_rev, q), int(to_mont(n_inv, q))


# PRODUCTS

def negacyclic_mul_schoolbook(a, b, q):
    a = words(a) % np.uint64(q)
    b = words(b) % np.uint64(q)
    n = a.size
    qq = np.uint64(q)

    # Every addend is below 2q < 2^32 and N <= 2^16, so the sums fit in 64 bits until the end.
    total = np.zeros(n, dtype=np.uint64)
    for i in np.flatnonzero(a):
        term = b * a[i] % qq
        total[i:] += term[:n - i]
        total[:i] += qq - term[n - i:]
    return total % qq


def negacyclic_mul_ntt(a, b, q, psi):
    return intt(ntt(a, q, psi) * ntt(b, q, psi) % np.uint64(q), q, psi)


# PERMUTATIONS

def _signed_move(a, destination, q):
    """Place a[i] at destination[i] mod 2N, negated where destination[i] >= N."""
    a = words(a) % np.uint64(q)
    n = a.size
    destination = np.asarray(destination, dtype=np.int64) % (2 * n)
    wrapped = destination >= n
    result = np.empty(n, dtype=np.uint64)
    result[destination % n] = np.where(wrapped, (np.uint64(q) - a) % np.uint64(q), a)
    return result


def check_galois_element(k, n):
    if k % 2 == 0:
        raise ValueError(f"automorphism exponent {k} is even")
    return k % (2 * n)


def automorph_coef(a, k, q):
    n = len(a)
    k = check_galois_element(k, n)
    return _signed_move(a, np.arange(n, dtype=np.int64) * k, q)


def automorph_eval_sources(n, k):
    """Source slot of every output slot of an evaluation-form automorphism."""
    k = check_galois_element(k, n)
    exponent = eval_exponents(n) * k % (2 * n)
    slot_of_exponent = np.empty(n, dtype=np.int64)
    slot_of_exponent[(eval_exponents(n) - 1) // 2] = np.arange(n)
    return slot_of_exponent[(exponent - 1) // 2]


def automorph_eval(values, k):
    return words(values)[automorph_eval_sources(len(values), k)]


def galois_inverse(k, n):
    return pow(check_galois_element(k, n), -1, 2 * n)


def monomial_mul(a, power, q, subtract_source=False):
    """X^power * a, or X^power * a - a for blind rotation, with 0 <= power < 2N."""
    n = len(a)
    if not 0 <= power < 2 * n:
        raise ValueError(f"monomial power {power} is outside [0, {2 * n})")
    rotated = _signed_move(a, np.arange(n, dtype=np.int64) + power, q)
    if subtract_source:
        return (rotated + np.uint64(q) - words(a) % np.uint64(q)) % np.uint64(q)
    return rotated


# SAMPLE EXTRACTION

def extract_lwe(a, b, index, q):
    """LWE sample (a', b') at coefficient index of RLWE (a, b) with phase b - a*s."""
    a = words(a) % np.uint64(q)
    n = a.size
    j = np.arange(n, dtype=np.int64)
    source = (index - j) % n
    mask = np.where(j <= index, a[source], (np.uint64(q) - a[source]) % np.uint64(q))
    return mask, words(b)[index] % np.uint64(q)


def extract_lwe_many(a, b, indices, q):
    masks = np.empty((len(indices), len(a)), dtype=np.uint64)
    bodies = np.empty(len(indices), dtype=np.uint64)
    for row, index in enumerate(indices):
        masks[row], bodies[row] = extract_lwe(a, b, index, q)
    return masks, bodies
