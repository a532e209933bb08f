import numpy as np

from .arith import from_mont, mont_mul, to_mont, words
from .image import WORDS_PER_BEAT
from .poly import log2_exact

ROW_RECORDS_PER_BEAT = 8


def bitrev(value, bits):
    result = 0
    for _ in range(bits):
        result = result << 1 | value & 1
        value >>= 1
    return result


# PASS SCHEDULE

def pass_stages(n):
    """First stage s_k and radix of every forward pass, for log2 N = n."""
    passes = [(2 * k, 4) for k in range(n // 2)]
    if n % 2:
        passes.append((n - 1, 2))
    return passes


def _layout(n, lane_bits):
    passes = pass_stages(n)
    classes = sorted({min(stage, lane_bits) for stage, _ in passes})
    lane_base = {}
    beat = 1
    for m in classes:
        vector_beats = -(-max(WORDS_PER_BEAT, 1 << m) // WORDS_PER_BEAT)
        lane_base[m] = beat
        beat += 2 * vector_beats
    row_base = []
    for stage, _ in passes:
        records = 1 << max(0, stage - lane_bits)
        row_base.append(beat)
        beat += max(1, records // ROW_RECORDS_PER_BEAT)
    return passes, lane_base, row_base, beat


def table_beats(degree, lanes):
    return _layout(log2_exact(degree), log2_exact(lanes))[3]


# TABLE IMAGE

def twiddle_table(q, degree, psi, lanes, inverse=False):
    """Compact twiddle table words (Montgomery form), in the layout of the NTT section."""
    n = log2_exact(degree)
    lane_bits = log2_exact(lanes)
    root = pow(psi, -1, q) if inverse else psi
    passes, lane_base, row_base, beats = _layout(n, lane_bits)
    table = np.zeros(beats * WORDS_PER_BEAT, dtype=np.uint64)

    def mont(exponent):
        return int(to_mont(pow(root, exponent, q), q))

    table[0] = mont(degree // 2)

    for m, base in lane_base.items():
        width = max(WORDS_PER_BEAT, 1 << m)
        first = base * WORDS_PER_BEAT
        second = first + -(-width // WORDS_PER_BEAT) * WORDS_PER_BEAT
        for j in range(width):
            exponent = bitrev(j % (1 << m), n)
            table[first + j] = mont(exponent)
            table[second + j] = mont(exponent // 2)

    for (stage, radix), base in zip(passes, row_base):
        for h in range(1 << max(0, stage - lane_bits)):
            exponent = bitrev(h * lanes, n)
            word = base * WORDS_PER_BEAT + 2 * h
            table[word] = mont((1 << (n - 1 - stage)) + exponent)
            if radix == 4:
                table[word + 1] = mont((1 << (n - 2 - stage)) + exponent // 2)
    return table


# CONSTANT-GEOMETRY TRANSFORM FROM A TABLE

def _pass_twiddles(table, q, degree, lanes, index, inverse):
    """t0, t1, t2 of every butterfly of forward pass index, formed from the table as the unit does."""
    n = log2_exact(degree)
    lane_bits = log2_exact(lanes)
    passes, lane_base, row_base, _ = _layout(n, lane_bits)
    stage, radix = passes[index]
    m = min(stage, lane_bits)
    width = max(WORDS_PER_BEAT, 1 << m)
    first = lane_base[m] * WORDS_PER_BEAT
    second = first + -(-width // WORDS_PER_BEAT) * WORDS_PER_BEAT
    butterflies = degree // radix
    p = np.arange(butterflies, dtype=np.int64)
    group = p // lanes
    lane = p % lanes
    records = 1 << max(0, stage - lane_bits)
    record = row_base[index] * WORDS_PER_BEAT + 2 * (group % records)
    l0 = words(table[first + lane % width])
    l1 = words(table[second + lane % width])
    p0 = words(table[record])
    p1 = words(table[record + 1])
    t0 = mont_mul(p0, l0, q)
    t1 = mont_mul(p1, l1, q)
    t2 = mont_mul(mont_mul(p1, np.uint64(table[0]), q), l1, q)
    return [from_mont(t, q) for t in (t0, t1, t2)], radix


def ntt_from_table(coefficients, q, table, lanes):
    """Forward transform by the constant-geometry passes and the compact table, for cross-checks."""
    x = words(coefficients) % np.uint64(q)
    degree = x.size
    qq = np.uint64(q)
    for index in range(len(pass_stages(log2_exact(degree)))):
        (t0, t1, t2), radix = _pass_twiddles(table, q, degree, lanes, index, False)
        quarter = degree // radix
        inputs = [x[k * quarter:(k + 1) * quarter] for k in range(radix)]
        if radix == 4:
            a0, a2 = inputs[0], inputs[2] * t0 % qq
            a1, a3 = inputs[1], inputs[3] * t0 % qq
            y0, y2 = (a0 + a2) % qq, (a0 + qq - a2) % qq
            y1, y3 = (a1 + a3) % qq, (a1 + qq - a3) % qq
            y1, y3 = y1 * t1 % qq, y3 * t2 % qq
            outputs = [(y0 + y1) % qq, (y0 + qq - y1) % qq, (y2 + y3) % qq, (y2 + qq - y3) % qq]
        else:
            lower = inputs[1] * t0 % qq
            outputs = [(inputs[0] + lower) % qq, (inputs[0] + qq - lower) % qq]
        x = np.stack(outputs, axis=1).reshape(degree)
    return x


def intt_from_table(values, q, table, lanes, scale_mont=None):
    """Inverse transform by the transposed passes, then the scaling by N^-1, or by scale_mont
    (Montgomery form) where the micro-operation supplies it."""
    x = words(values) % np.uint64(q)
    degree = x.size
    qq = np.uint64(q)
    for index in reversed(range(len(pass_stages(log2_exact(degree))))):
        (t0, t1, t2), radix = _pass_twiddles(table, q, degree, lanes, index, True)
        inputs = [x[k::radix] for k in range(radix)]
        if radix == 4:
            x0, x1, x2, x3 = inputs
            y0, y1 = (x0 + x1) % qq, (x0 + qq - x1) % qq * t1 % qq
            y2, y3 = (x2 + x3) % qq, (x2 + qq - x3) % qq * t2 % qq
            outputs = [(y0 + y2) % qq, (y1 + y3) % qq,
                       (y0 + qq - y2) % qq * t0 % qq, (y1 + qq - y3) % qq * t0 % qq]
        else:
            x0, x1 = inputs
            outputs = [(x0 + x1) % qq, (x0 + qq - x1) % qq * t0 % qq]
        x = np.concatenate(outputs)
    if scale_mont is None:
        return x * np.uint64(pow(degree, -1, q)) % qq
    return mont_mul(x, np.uint64(scale_mont), q)
