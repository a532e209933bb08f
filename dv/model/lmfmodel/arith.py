import numpy as np

WORD_BITS = 32
MONT_BITS = 32
MONT_R = 1 << MONT_BITS
MONT_MASK = MONT_R - 1
RESIDUE_MODULUS = 127


def words(values):
    return np.asarray(values, dtype=np.uint64)


def mod_add(a, b, q):
    return (words(a) + words(b)) % np.uint64(q)


def mod_sub(a, b, q):
    return (words(a) + np.uint64(q) - words(b)) % np.uint64(q)


def mod_neg(a, q):
    return (np.uint64(q) - words(a)) % np.uint64(q)


def mod_mul(a, b, q):
    return words(a) * words(b) % np.uint64(q)


# MONTGOMERY FORM

def r_inverse(q):
    return pow(MONT_R, -1, q)


def to_mont(value, q):
    return words(value) % np.uint64(q) * np.uint64(MONT_R % q) % np.uint64(q)


def from_mont(value, q):
    return mod_mul(value, r_inverse(q), q)


def mont_mul(a, b, q):
    """a * b * 2^-32 mod q for canonical a and b."""
    return mod_mul(mod_mul(a, b, q), r_inverse(q), q)


def redc(a, b, q):
    """Word-level REDC, as a multiplier lane computes it, to cross-check mont_mul."""
    q_neg_inv = np.uint64((-pow(q, -1, MONT_R)) % MONT_R)
    mask = np.uint64(MONT_MASK)
    product = words(a) * words(b)
    quotient = (product & mask) * q_neg_inv & mask
    total = product + quotient * np.uint64(q)
    result = total >> np.uint64(MONT_BITS)
    return np.where(result >= np.uint64(q), result - np.uint64(q), result)


def scalar_mul(a, scalar_mont, q):
    return mont_mul(a, np.uint64(scalar_mont), q)


def mul_acc(acc, a, b, q):
    return mod_add(acc, mont_mul(a, b, q), q)


# FAULT CHECK RESIDUES

def res127(value):
    return words(value) % np.uint64(RESIDUE_MODULUS)
