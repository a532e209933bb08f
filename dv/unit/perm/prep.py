#!/usr/bin/env python3
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import lmfmodel as model  # noqa: E402

# Opcodes and completion codes of the micro-operation bus.
AUTO_EVAL, AUTO_COEF, MONO, MONO_SUB, EXTRACT = 0x30, 0x31, 0x32, 0x33, 0x34
MONO_INDIRECT, MONO_SUB_INDIRECT = 0x35, 0x36
CLEAN, RESIDUE, UNCORR, ABORTED = 0, 1, 2, 4

# Bench commands.
END, LOAD, ISSUE, WAIT, CHECK, KILL, FAULT, IDLE = 0, 1, 2, 3, 4, 5, 6, 7
POISON, CHECKPOISON, COUNT, CLEARCOUNT, STALL, RESET, TIME, FILL = 8, 9, 10, 11, 12, 13, 14, 15
SUM, CORRUPT, ALLPOISON = 16, 17, 18

# Fault kinds.
FAULT_LANE, FAULT_WRITE, FAULT_XLT, FAULT_NET, FAULT_TAG = 1, 2, 3, 4, 5

SRC_BASE = 0
DST_BASE = 1024
EXP_BASE = 512  # exponent limb of the indirect monomials, degrees up to 4,096


class Script:
    def __init__(self, outdir, name, lanes, q):
        self.outdir = outdir
        self.name = name
        self.lanes = lanes
        self.q = q
        self.lines = []
        self.files = 0
        self.tag = 0

    def pages(self, n):
        return n // (4 * self.lanes)

    def limb_file(self, words):
        ident = self.files
        self.files += 1
        path = os.path.join(self.outdir, f"{self.name}_d{ident}.hex")
        with open(path, "w") as handle:
            handle.write("\n".join(f"{int(word):08x}" for word in words) + "\n")
        return ident

    def load(self, limbs, base):
        n = len(limbs[0])
        for index, words in enumerate(limbs):
            self.lines.append((LOAD, self.limb_file(words), base + index * self.pages(n),
                               self.pages(n)))

    def check(self, limbs, base):
        n = len(limbs[0])
        for index, words in enumerate(limbs):
            self.lines.append((CHECK, self.limb_file(words), base + index * self.pages(n),
                               self.pages(n)))

    def check_sum(self, words, base):
        """Check a limb against a weighted sum of its expected words, as the bench forms it."""
        index = np.arange(len(words), dtype=np.uint64)
        with np.errstate(over="ignore"):
            weight = (index * np.uint64(0x9E3779B97F4A7C15) + np.uint64(1)) | np.uint64(1)
            total = int(np.sum(np.asarray(words, dtype=np.uint64) * weight, dtype=np.uint64))
        self.lines.append((SUM, base, self.pages(len(words)), total >> 32, total & 0xFFFFFFFF))

    def next_tag(self):
        self.tag = (self.tag + 1) % 32
        return self.tag

    def issue(self, opcode, n, cnt, imm, src=SRC_BASE, dst=DST_BASE, ctx=1, tag=None, retry=0,
              src1=EXP_BASE):
        tag = self.next_tag() if tag is None else tag
        self.lines.append((ISSUE, opcode, n.bit_length() - 1, cnt, ctx, tag, self.q,
                           imm & 0xFFFFFFFF, src, dst, self.pages(n), retry, src1))
        return tag

    def run(self, opcode, n, imm, limbs, expected, status=CLEAN, src=SRC_BASE, dst=DST_BASE,
            count=True):
        """Load, fill the destination, issue, wait, check values and single writes."""
        self.load(limbs, src)
        self.lines.append((FILL, dst, self.pages(n), len(expected)))
        self.lines.append((CLEARCOUNT, dst, self.pages(n), len(expected)))
        cnt = len(expected) - 1
        tag = self.issue(opcode, n, cnt, imm, src, dst)
        self.lines.append((WAIT, tag, status))
        if status == CLEAN:
            self.check(expected, dst)
            if count:
                self.lines.append((COUNT, dst, self.pages(n), len(expected)))
        return tag

    def add(self, *fields):
        self.lines.append(fields)

    def write(self):
        with open(os.path.join(self.outdir, f"{self.name}.txt"), "w") as handle:
            for line in self.lines + [(END,)]:
                handle.write(" ".join(str(int(field)) for field in line) + "\n")


# EXPECTED VALUES

def expected(opcode, limb, imm, q):
    if opcode == AUTO_EVAL:
        return model.automorph_eval(limb, imm)
    if opcode == AUTO_COEF:
        return model.automorph_coef(limb, imm, q)
    if opcode == MONO:
        return model.monomial_mul(limb, imm % (2 * len(limb)), q)
    if opcode == MONO_SUB:
        return model.monomial_mul(limb, imm % (2 * len(limb)), q, subtract_source=True)
    return model.extract_lwe(limb, np.zeros(len(limb), dtype=np.uint64), imm % len(limb), q)[0]


def destination_of(opcode, n, imm, q, word):
    """Result word that a source word reaches, found by moving a marker through the model."""
    marker = np.zeros(n, dtype=np.uint64)
    marker[word] = 1
    moved = expected(MONO if opcode == MONO_SUB else opcode, marker, imm, q)
    places = np.flatnonzero(moved != 0)
    assert len(places) == 1
    return int(places[0])


def random_limb(rng, n, q):
    generator = np.random.default_rng(rng.randrange(1 << 32))
    return generator.integers(0, q, size=n, dtype=np.uint64)


def single(script, rng, opcode, n, imm, cnt=0):
    q = script.q
    limbs = [random_limb(rng, n, q) for _ in range(cnt + 1)]
    if opcode == EXTRACT:
        results = [expected(opcode, limbs[0], imm + index, q) for index in range(cnt + 1)]
        limbs = limbs[:1]
    else:
        results = [expected(opcode, limb, imm, q) for limb in limbs]
    return script.run(opcode, n, imm, limbs, results)


def odd_exponents(rng, n, brief=False):
    if brief:
        return [3, 2 * n - 1, 2 * rng.randrange(n) + 1]
    return [1, 3, 5, 2 * n - 1, 2 * rng.randrange(n) + 1]


# SCRIPTS

def functional(script, rng, degrees, mono_sweep, large, brief=False):
    q = script.q
    lanes = script.lanes

    # every class of k, both forms, single limbs and runs
    for n in degrees:
        for k in odd_exponents(rng, n, brief):
            single(script, rng, AUTO_EVAL, n, k)
            single(script, rng, AUTO_COEF, n, k)
        single(script, rng, AUTO_EVAL, n, 2 * rng.randrange(n) + 1, cnt=1 if brief else 2)
        single(script, rng, AUTO_COEF, n, 2 * rng.randrange(n) + 1, cnt=1 if brief else 3)

    # k then its inverse is the identity
    n = degrees[-1]
    for opcode in (AUTO_EVAL, AUTO_COEF):
        k = 2 * rng.randrange(n) + 1
        limb = random_limb(rng, n, q)
        middle = expected(opcode, limb, k, q)
        script.run(opcode, n, k, [limb], [middle])
        tag = script.issue(opcode, n, 0, model.galois_inverse(k, n), src=DST_BASE, dst=SRC_BASE)
        script.add(WAIT, tag, CLEAN)
        script.check([limb], SRC_BASE)

    # monomials: every power for the smallest degree, random ones otherwise
    for n in degrees:
        if mono_sweep and n == degrees[0]:
            powers = range(2 * n)
        elif brief:
            powers = [0, n + lanes + 1, rng.randrange(2 * n)]
        else:
            powers = sorted({0, 1, lanes - 1, lanes, n - 1, n, n + lanes + 1, 2 * n - 1}
                            | {rng.randrange(2 * n) for _ in range(4)})
        limb = random_limb(rng, n, q)
        script.load([limb], SRC_BASE)
        for power in powers:
            script.add(FILL, DST_BASE, script.pages(n), 1)
            script.add(CLEARCOUNT, DST_BASE, script.pages(n), 1)
            tag = script.issue(MONO, n, 0, power)
            script.add(WAIT, tag, CLEAN)
            if mono_sweep and n == degrees[0]:
                script.check_sum(expected(MONO, limb, power, q), DST_BASE)
            else:
                script.check([expected(MONO, limb, power, q)], DST_BASE)
            script.add(COUNT, DST_BASE, script.pages(n), 1)
        sub_powers = (lanes + 3, 2 * n - 1) if brief else \
            (0, 1, lanes - 1, lanes + 3, n, 2 * n - 1, rng.randrange(2 * n))
        for power in sub_powers:
            single(script, rng, MONO_SUB, n, power)
        single(script, rng, MONO_SUB, n, rng.randrange(2 * n), cnt=1 if brief else 2)
        single(script, rng, MONO, n, rng.randrange(2 * n), cnt=1 if brief else 3)

    # sample extraction: first, last, no priming read, and a run of eight
    for n in degrees:
        for index in (0, n - 1, lanes - 1) if brief else (0, n - 1, lanes - 1, rng.randrange(n)):
            single(script, rng, EXTRACT, n, index)
        single(script, rng, EXTRACT, n, rng.randrange(n - 8), cnt=3 if brief else 7)

    # the rest of the degree range
    for n in large:
        for opcode in (AUTO_EVAL, AUTO_COEF):
            single(script, rng, opcode, n, 2 * rng.randrange(n) + 1)
        single(script, rng, MONO_SUB, n, rng.randrange(2 * n))
        single(script, rng, EXTRACT, n, rng.randrange(n))


def faults(script, rng, n, brief=False):
    q = script.q

    # poisoned source word: poisoned result word in its place, and UNCORR
    for opcode, imm in ((AUTO_EVAL, 2 * rng.randrange(n) + 1), (AUTO_COEF, 2 * rng.randrange(n) + 1),
                        (MONO_SUB, rng.randrange(2 * n))):
        limb = random_limb(rng, n, q)
        word = rng.randrange(n)
        script.load([limb], SRC_BASE)
        script.add(POISON, SRC_BASE, script.pages(n), word)
        tag = script.issue(opcode, n, 0, imm)
        script.add(WAIT, tag, UNCORR)
        script.add(CHECKPOISON, DST_BASE, script.pages(n), destination_of(opcode, n, imm, q, word))
        if opcode == MONO_SUB:
            script.add(CHECKPOISON, DST_BASE, script.pages(n), word)

    # residue failures in both subtractors, the write port and the network, and the tag parity
    # (lane, then bit 2 of the page, the sign and the parity bit); each reissued clean
    pidx_w = 16 - (script.lanes.bit_length() - 1) - 2
    injections = [(FAULT_LANE, (20, 3, 0, 40)), (FAULT_LANE, (30, 7, 1, 40)),
                  (FAULT_LANE, (25, 11, 0, 0)), (FAULT_LANE, (25, 2, 1, 5)),
                  (FAULT_WRITE, (9, 0, 0, 0)), (FAULT_NET, (18, 0, 0, 0)),
                  (FAULT_TAG, (6, 5, 2, 0)), (FAULT_TAG, (6, 9, pidx_w, 0)),
                  (FAULT_TAG, (6, 14, pidx_w + 1, 0))]
    for kind, arguments in injections[1:] if brief else injections:
        opcode = MONO_SUB if kind == FAULT_LANE and arguments[2] == 1 else AUTO_COEF
        imm = rng.randrange(2 * n) if opcode == MONO_SUB else 2 * rng.randrange(n) + 1
        limb = random_limb(rng, n, q)
        script.load([limb], SRC_BASE)
        script.add(FAULT, kind, *arguments)
        tag = script.issue(opcode, n, 0, imm)
        script.add(WAIT, tag, RESIDUE)
        script.add(CLEARCOUNT, DST_BASE, script.pages(n), 1)
        script.issue(opcode, n, 0, imm, tag=tag, retry=1)
        script.add(WAIT, tag, CLEAN)
        script.check([expected(opcode, limb, imm, q)], DST_BASE)
        script.add(COUNT, DST_BASE, script.pages(n), 1)

    # translation error
    script.add(FAULT, FAULT_XLT, 1, 0, 0, 0)
    tag = script.issue(AUTO_EVAL, n, 1, 3)
    script.add(WAIT, tag, UNCORR)

    # parameters the unit refuses
    tag = script.issue(AUTO_EVAL, n, 0, 6)
    script.add(WAIT, tag, UNCORR)
    tag = script.issue(MONO, 512, 0, 3)
    script.add(WAIT, tag, UNCORR)

    # kill of a running operation, of another context, and an issue during a kill
    limb = random_limb(rng, n, q)
    script.load([limb], SRC_BASE)
    script.add(KILL, 1, 60, 0)
    tag = script.issue(AUTO_COEF, n, 3, 5, ctx=1)
    script.add(WAIT, tag, ABORTED)
    script.add(IDLE, 4)
    script.add(KILL, 2, 40, 0)
    tag = script.issue(MONO, n, 0, 77, ctx=1)
    script.add(WAIT, tag, CLEAN)
    script.check([expected(MONO, limb, 77, q)], DST_BASE)
    script.add(KILL, 3, 3, 0)
    tag = script.issue(MONO_SUB, n, 3, 11, ctx=3)
    script.add(WAIT, tag, ABORTED)
    script.add(IDLE, 4)
    script.add(KILL, 4, 0, 30)
    script.add(IDLE, 2)
    tag = script.issue(MONO, n, 0, 5, ctx=4)
    script.add(WAIT, tag, ABORTED)
    script.add(IDLE, 20)
    single(script, rng, AUTO_EVAL, n, 7)

    # reset in mid-operation, then an operation offered in the first cycle after it
    script.issue(AUTO_COEF, n, 1, 9)
    script.add(RESET, 150, 4)
    limb = random_limb(rng, n, q)
    script.load([limb], SRC_BASE)
    script.add(FILL, DST_BASE, script.pages(n), 1)
    script.add(CLEARCOUNT, DST_BASE, script.pages(n), 1)
    tag = script.issue(MONO_SUB, n, 0, 333)
    script.add(WAIT, tag, CLEAN)
    script.check([expected(MONO_SUB, limb, 333, q)], DST_BASE)
    script.add(COUNT, DST_BASE, script.pages(n), 1)


def stops(script, rng, brief=False):
    """AUTO_COEF of one context stopped at points across its run, then another context's."""
    q = script.q
    lanes = script.lanes
    stopped_n, next_n = 4096, 1024
    stopped_src, next_src, next_dst = SRC_BASE, 256, 1536
    source = random_limb(rng, stopped_n, q)
    script.load([source] * 4, stopped_src)
    limb = random_limb(rng, next_n, q)
    script.load([limb], next_src)
    result = expected(AUTO_COEF, limb, 0x45F, q)
    rows = stopped_n // lanes

    def next_operation():
        script.add(FILL, next_dst, script.pages(next_n), 1)
        script.add(CLEARCOUNT, next_dst, script.pages(next_n), 1)
        tag = script.issue(AUTO_COEF, next_n, 0, 0x45F, src=next_src, dst=next_dst, ctx=4)
        script.add(WAIT, tag, CLEAN)
        script.check([result], next_dst)
        script.add(COUNT, next_dst, script.pages(next_n), 1)

    # kill of context 9 at points from before its first read to near its end
    delays = [0, 40, rows // 2, rows + 20] if brief else list(range(0, rows + 40, 24)) + [3, 7]
    for delay in delays:
        script.add(KILL, 9, delay, 0)
        tag = script.issue(AUTO_COEF, stopped_n, 0, 0x5A3, src=stopped_src, ctx=9)
        script.add(WAIT, tag, ABORTED)
        next_operation()

    # failed translation of a later limb, answered while an earlier one streams
    blocks = 2 * script.pages(stopped_n) // 8
    points = [blocks + 3, 2 * blocks + 1] if brief else \
        [blocks, blocks + 5, 2 * blocks, 2 * blocks + 7, 3 * blocks, 3 * blocks + 9]
    for point in points:
        script.add(FAULT, FAULT_XLT, point, 0, 0, 0)
        tag = script.issue(AUTO_COEF, stopped_n, 3, 0x1C7, src=stopped_src, ctx=9)
        script.add(WAIT, tag, UNCORR)
        next_operation()


def exponent_limb(rng, n, q, index, value):
    """Random residues with the exponent word placed at index."""
    limb = random_limb(rng, n, q)
    limb[index] = value
    return limb


def indirect(script, rng, degrees, brief=False):
    """Monomials whose exponent is word IMM mod N of the SRC1 limb, taken modulo 2N."""
    q = script.q
    lanes = script.lanes
    for n in degrees:
        values = [0, n, 2 * n - 1, 2 * n, q - 1, rng.randrange(q)]
        positions = [0, n - 1, lanes - 1, lanes, rng.randrange(n)]
        if brief:
            values = [0, n, 2 * n - 1, q - 1]
        for case, value in enumerate(values):
            index = positions[case % len(positions)]
            # IMM below N, at N and far above it select the same word
            imm = index + (0, n, 0x5A5A0000 & ~(n - 1))[case % 3]
            opcode = (MONO_INDIRECT, MONO_SUB_INDIRECT)[case % 2]
            cnt = case % 3 if not brief else case % 2
            limbs = [random_limb(rng, n, q) for _ in range(cnt + 1)]
            script.load([exponent_limb(rng, n, q, index, value)], EXP_BASE)
            power = value % (2 * n)
            base = MONO if opcode == MONO_INDIRECT else MONO_SUB
            script.run(opcode, n, imm, limbs, [expected(base, limb, power, q) for limb in limbs])

    n = degrees[0]

    # poisoned exponent: every written word poisoned, UNCORR
    for opcode in (MONO_INDIRECT, MONO_SUB_INDIRECT):
        index = rng.randrange(n)
        limbs = [random_limb(rng, n, q) for _ in range(2)]
        script.load(limbs, SRC_BASE)
        script.load([exponent_limb(rng, n, q, index, rng.randrange(2 * n))], EXP_BASE)
        script.add(POISON, EXP_BASE, script.pages(n), index)
        script.add(FILL, DST_BASE, script.pages(n), 2)
        tag = script.issue(opcode, n, 1, index + n)
        script.add(WAIT, tag, UNCORR)
        script.add(ALLPOISON, DST_BASE, script.pages(n), 2)

    # exponent failing its carried residue: RESIDUE, then the reissue from clean data runs clean
    index = rng.randrange(n)
    value = rng.randrange(2 * n)
    limb = random_limb(rng, n, q)
    exponents = exponent_limb(rng, n, q, index, value)
    script.load([limb], SRC_BASE)
    script.load([exponents], EXP_BASE)
    script.add(CORRUPT, EXP_BASE, script.pages(n), index)
    tag = script.issue(MONO_SUB_INDIRECT, n, 0, index)
    script.add(WAIT, tag, RESIDUE)
    script.load([exponents], EXP_BASE)
    script.add(FILL, DST_BASE, script.pages(n), 1)
    script.add(CLEARCOUNT, DST_BASE, script.pages(n), 1)
    script.issue(MONO_SUB_INDIRECT, n, 0, index, tag=tag, retry=1)
    script.add(WAIT, tag, CLEAN)
    script.check([expected(MONO_SUB, limb, value, q)], DST_BASE)
    script.add(COUNT, DST_BASE, script.pages(n), 1)

    # a residue error on another word of the exponent row does not matter
    script.add(CORRUPT, EXP_BASE, script.pages(n), index ^ 1)
    script.run(MONO_INDIRECT, n, index, [limb], [expected(MONO, limb, value, q)])

    # translation error on the exponent
    script.add(FAULT, FAULT_XLT, 0, 0, 0, 0)
    tag = script.issue(MONO_INDIRECT, n, 1, 5)
    script.add(WAIT, tag, UNCORR)

    # kill while the exponent is fetched, and an indirect monomial of another context after it
    script.add(KILL, 1, 2, 0)
    tag = script.issue(MONO_SUB_INDIRECT, n, 1, index, ctx=1)
    script.add(WAIT, tag, ABORTED)
    script.add(IDLE, 4)
    script.load([exponents], EXP_BASE)
    tag = script.run(MONO_INDIRECT, n, index, [limb], [expected(MONO, limb, value, q)])

    # back to back, each with its own exponent word
    limb = random_limb(rng, n, q)
    script.load([limb], SRC_BASE)
    for _ in range(2 if brief else 4):
        index = rng.randrange(n)
        value = rng.randrange(q)
        script.load([exponent_limb(rng, n, q, index, value)], EXP_BASE)
        script.add(FILL, DST_BASE, script.pages(n), 1)
        tag = script.issue(MONO_SUB_INDIRECT, n, 0, index)
        script.add(WAIT, tag, CLEAN)
        script.check([expected(MONO_SUB, limb, value % (2 * n), q)], DST_BASE)


def timing(script, rng, n):
    script.add(STALL, 0, 0, 2)
    for opcode, imm in ((AUTO_EVAL, 2 * rng.randrange(n) + 1), (AUTO_COEF, 2 * rng.randrange(n) + 1),
                        (MONO, rng.randrange(2 * n)), (MONO_SUB, rng.randrange(2 * n)),
                        (EXTRACT, rng.randrange(n))):
        tag = single(script, rng, opcode, n, imm)
        script.add(TIME, tag, n // script.lanes)
    script.add(STALL, 20, 20, 12)


def build_narrow(outdir, lanes=16):
    q = model.ntt_primes(31, 1 << 16)[0]

    rng = random.Random(1)
    full = Script(outdir, "script", lanes, q)
    functional(full, rng, [1024, 2048, 4096], True, [8192, 16384, 32768, 65536])
    faults(full, rng, 2048)
    stops(full, random.Random(6))
    indirect(full, random.Random(4), [1024, 2048, 4096])
    timing(full, rng, 4096)
    full.write()

    rng = random.Random(2)
    short = Script(outdir, "short", lanes, q)
    functional(short, rng, [1024], False, [], brief=True)
    faults(short, rng, 1024, brief=True)
    stops(short, random.Random(7), brief=True)
    indirect(short, random.Random(5), [1024], brief=True)
    short.write()


def build_wide(outdir, lanes=256):
    q = model.ntt_primes(31, 1 << 16)[0]
    rng = random.Random(3)
    full = Script(outdir, "script", lanes, q)
    functional(full, rng, [1024, 2048, 4096], True, [65536])
    faults(full, rng, 4096)
    timing(full, rng, 65536)
    full.write()


if __name__ == "__main__":
    os.makedirs(sys.argv[1], exist_ok=True)
    build_narrow(sys.argv[1])
