import numpy as np

from .arith import words


def gadget_fields(gadget_word):
    return gadget_word & 0x1F, gadget_word >> 8 & 0x1F


def decompose(x, q, base_log, levels):
    """Signed gadget digits of every word, digit 0 the most significant, each stored modulo q.

    The word is first rounded to levels digits of base B: v = floor((x B^l + floor(q/2)) / q) mod B^l.
    Digits are taken from the least significant up into [-B/2, B/2), passing the carry up and
    dropping the top carry.
    """
    base = 1 << base_log
    total = base ** levels
    values = [(int(word) * total + q // 2) // q % total for word in words(x)]
    digits = np.zeros((levels, len(values)), dtype=np.uint64)
    for column, value in enumerate(values):
        carry = 0
        for position in range(levels):
            digit = value % base + carry
            value //= base
            carry = 1 if digit >= base // 2 else 0
            digit -= carry * base
            digits[levels - 1 - position, column] = digit % q
    return digits


def gadget_weights(q, base_log, levels):
    """q / B^(j+1) rounded, the weight of digit j, for reconstruction checks."""
    base = 1 << base_log
    return [(q + base ** (j + 1) // 2) // base ** (j + 1) for j in range(levels)]


def rounded_div(x, multiplier, q):
    return np.array([(int(word) * multiplier + q // 2) // q for word in words(x)], dtype=np.uint64)


def quotient_remainder(x, multiplier, q):
    products = [int(word) * multiplier for word in words(x)]
    return (np.array([p // q for p in products], dtype=np.uint64),
            np.array([p % q for p in products], dtype=np.uint64))
