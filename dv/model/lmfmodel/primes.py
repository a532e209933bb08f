import galois

MIN_DEGREE = 1024
MAX_DEGREE = 65536
MIN_MODULUS = 1 << 20
MAX_MODULUS = 1 << 31


def is_power_of_two(value):
    return value > 0 and value & (value - 1) == 0


def is_ntt_friendly(q, n):
    return q % (2 * n) == 1 and galois.is_prime(q)


def check_parameters(q, n):
    if not is_power_of_two(n) or not MIN_DEGREE <= n <= MAX_DEGREE:
        raise ValueError(f"degree {n} is not a power of two from {MIN_DEGREE} to {MAX_DEGREE}")
    if not MIN_MODULUS < q < MAX_MODULUS:
        raise ValueError(f"modulus {q} is outside (2^20, 2^31)")
    if not is_ntt_friendly(q, n):
        raise ValueError(f"modulus {q} is not a prime equal to 1 mod {2 * n}")


def ntt_primes(bits, n, count=1):
    """Largest primes q with 2^(bits-1) < q < 2^bits and q = 1 mod 2n, in falling order."""
    if not is_power_of_two(n):
        raise ValueError(f"degree {n} is not a power of two")
    step = 2 * n
    low = 1 << (bits - 1)
    candidate = ((1 << bits) - 2) // step * step + 1
    primes = []
    while candidate > low and len(primes) < count:
        if galois.is_prime(candidate):
            primes.append(candidate)
        candidate -= step
    if len(primes) < count:
        raise ValueError(f"only {len(primes)} primes of {bits} bits are 1 mod {step}")
    return primes


def is_primitive_root(root, order, q):
    # Order is a power of two, so one check of the half power is enough.
    return pow(root, order, q) == 1 and pow(root, order // 2, q) != 1


def primitive_root_2n(q, n):
    """Primitive 2n-th root of unity, taken from the smallest generator of Z_q^*."""
    if (q - 1) % (2 * n):
        raise ValueError(f"{q} has no 2*{n}-th root of unity")
    generator = galois.primitive_root(q)
    psi = pow(generator, (q - 1) // (2 * n), q)
    assert is_primitive_root(psi, 2 * n, q)
    return psi
