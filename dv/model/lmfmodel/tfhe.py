import numpy as np

from .arith import mod_add, mod_sub, to_mont, words
from .poly import automorph_coef, negacyclic_mul_schoolbook, ntt
from .scale import gadget_weights


def small(rng, n, bound, q):
    return (rng.integers(-bound, bound + 1, size=n) % q).astype(np.uint64)


def centered(values, q):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values > q // 2, values - q, values)


def rlwe_encrypt(message, secret, q, rng, noise=4):
    """(a, b) with phase b - a s = message + e."""
    n = len(secret)
    a = rng.integers(0, q, size=n, dtype=np.uint64)
    b = mod_add(mod_add(negacyclic_mul_schoolbook(a, secret, q), small(rng, n, noise, q), q),
                words(message) % np.uint64(q), q)
    return a, b


def rlwe_phase(a, b, secret, q):
    return mod_sub(b, negacyclic_mul_schoolbook(a, secret, q), q)


def rgsw_key_limbs(mu, secret, q, psi, base_log, levels, rng, noise=4):
    """External product key: row r = p * l + j, limb c, in evaluation and Montgomery form.

    Row j of the a digits adds mu * g_j to its a limb, row l + j of the b digits to its b limb,
    so that the product's phase is mu times the input's phase.
    """
    n = len(secret)
    rows = []
    for p in range(2):
        for weight in gadget_weights(q, base_log, levels):
            a, b = rlwe_encrypt(np.zeros(n, dtype=np.uint64), secret, q, rng, noise)
            scaled = words(mu) * np.uint64(weight) % np.uint64(q)
            if p == 0:
                a = mod_add(a, scaled, q)
            else:
                b = mod_add(b, scaled, q)
            rows.append([to_mont(ntt(limb, q, psi), q) for limb in (a, b)])
    return np.array([limb for row in rows for limb in row], dtype=np.uint64)


def automorphism_key_limbs(galois, secret, q, psi, base_log, levels, rng, noise=4):
    """Key switching key from s(X^galois) back to s, row j limb c, evaluation and Montgomery form.

    Row j encrypts -g_j s(X^galois), so that the digits of the automorphism's a, multiplied into
    the rows and added to its b, give a ciphertext under s with the same phase.
    """
    moved = automorph_coef(secret, galois, q)
    rows = []
    for weight in gadget_weights(q, base_log, levels):
        a, b = rlwe_encrypt(mod_sub(0, words(moved) * np.uint64(weight) % np.uint64(q), q), secret,
                            q, rng, noise)
        rows += [to_mont(ntt(limb, q, psi), q) for limb in (a, b)]
    return np.array(rows, dtype=np.uint64)
