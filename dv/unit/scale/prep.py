#!/usr/bin/env python3
"""Writes the scaling unit test script and limb images from the scaling micro-operation arithmetic."""
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mau"))
from prep import (C_CHECK, C_END, C_FAULT, C_IDLE, C_ISSUE, C_KILL, C_LOAD, C_PAGES,  # noqa: E402
                  C_RESET, C_STALL, C_UPSET, C_WAIT, C_WRERR, C_XERR, POISON, ST_ABORTED, ST_CLEAN,
                  ST_RESIDUE, ST_UNCORR, Prime, prime_near)

LANES = 16
PAGES = 2048
MASK = (1 << 32) - 1
OPS = {"DECOMP": 0x40, "RDIV": 0x41, "QREM": 0x42}

# upset targets of C_UPSET, as numbered in scale_bench.sv
U_UOP_Q, U_UOP_IMM, U_UOP_MU, U_Q, U_Q_RES, U_MU, U_MU_RES, U_IMM, U_IMM_RES = range(9)
U_BASE_LOG, U_LEVELS, U_WINDOW, U_HALF, U_IMM_EFF = range(9, 14)
U_FIELDS = (U_UOP_Q, U_UOP_IMM, U_UOP_MU)


def rdiv(x, imm, q):
    return ((x * imm + q // 2) // q) % q


def quotient(x, imm, q):
    return (x * imm // q) % q


def remainder(x, imm, q):
    return x * imm % q


def digits(x, base_log, levels, q):
    """Signed gadget digits of round(x * B^l / q), most significant first, each stored mod q."""
    base = 1 << base_log
    v = (x * (base ** levels) + q // 2) // q
    v %= base ** levels
    out = []
    carry = 0
    for _ in range(levels):
        d = (v % base) + carry
        v //= base
        if d >= base // 2:
            d -= base
            carry = 1
        else:
            carry = 0
        out.append(d)
    out.reverse()
    return [d % q for d in out]


class Script:
    def __init__(self, outdir, seed, name):
        self.outdir = outdir
        self.name = name
        self.rng = random.Random(seed)
        self.lines = []
        self.files = 0
        self.free_pages = list(range(PAGES))
        self.rng.shuffle(self.free_pages)
        self.pages = {}
        self.limbs = {}
        self.tag = 0

    def emit(self, *fields):
        self.lines.append(" ".join(str(int(f)) for f in fields))

    def write_words(self, words):
        name = os.path.join(self.outdir, "%s_%d.hex" % (self.name, self.files))
        with open(name, "w") as out:
            out.write("\n".join("%09x" % w for w in words) + "\n")
        self.files += 1
        return self.files - 1

    def handle(self, h, logn):
        count = (1 << logn) // (4 * LANES)
        if h not in self.pages or len(self.pages[h]) != count:
            self.pages[h] = [self.free_pages.pop() for _ in range(count)]
            self.emit(C_PAGES, h, count, *self.pages[h])
        return self.pages[h]

    def load(self, h, logn, words):
        self.handle(h, logn)
        self.limbs[h] = list(words)
        self.emit(C_LOAD, h, self.write_words(words))

    def random_limb(self, logn, q, extra=()):
        n = 1 << logn
        words = [self.rng.randrange(q) for _ in range(n)]
        edges = [0, 1, 2, q - 1, q - 2, q // 2, q // 2 + 1] + list(extra)
        for i, value in enumerate(edges):
            words[(i * 37) % n] = value
        return words

    def next_tag(self):
        self.tag = (self.tag + 1) % 32
        return self.tag

    def issue(self, op, p, logn, dst, src0, cnt=0, imm=0, ctx=1, tag=None, retry=0):
        tag = self.next_tag() if tag is None else tag
        self.emit(C_ISSUE, tag, ctx, OPS[op], cnt, logn, dst, src0, 0, 0, p.q, p.qinv, p.mu, 0,
                  imm, retry)
        return tag

    def model(self, op, p, logn, dst, src0, cnt=0, imm=0):
        q = p.q
        poisoned = False
        outs = []
        if op == "RDIV":
            for limb in range(cnt + 1):
                src = self.limbs[src0 + limb]
                outs.append([rdiv(w & MASK, imm, q) | (w & POISON) for w in src])
        elif op == "QREM":
            src = self.limbs[src0]
            outs.append([quotient(w & MASK, imm, q) | (w & POISON) for w in src])
            outs.append([remainder(w & MASK, imm, q) | (w & POISON) for w in src])
        else:
            base_log, levels = imm & 31, (imm >> 8) & 31
            src = self.limbs[src0]
            per_word = [digits(w & MASK, base_log, levels, q) for w in src]
            for j in range(levels):
                outs.append([per_word[i][j] | (src[i] & POISON) for i in range(len(src))])
        for limb, words in enumerate(outs):
            self.handle(dst + limb, logn)
            self.limbs[dst + limb] = words
            poisoned |= any(w & POISON for w in words)
        return len(outs), poisoned

    def check(self, h):
        self.emit(C_CHECK, h, self.write_words(self.limbs[h]))

    def run(self, op, p, logn, dst, src0, cnt=0, imm=0, ctx=1):
        limbs, poisoned = self.model(op, p, logn, dst, src0, cnt, imm)
        tag = self.issue(op, p, logn, dst, src0, cnt, imm, ctx)
        self.emit(C_WAIT, tag, ST_UNCORR if poisoned else ST_CLEAN)
        for limb in range(limbs):
            self.check(dst + limb)
        return tag

    def save(self):
        self.emit(C_END)
        with open(os.path.join(self.outdir, self.name + ".txt"), "w") as out:
            out.write("\n".join(self.lines) + "\n")


def gadget(base_log, levels):
    return (levels << 8) | base_log


def boundary_words(q, base_log, levels):
    """Sources whose rounded value lands on digit boundaries (B/2 - 1, B/2, B - 1, B^l - 1, ...)."""
    window = base_log * levels
    base = 1 << base_log
    targets = [base // 2 - 1, base // 2, base - 1, base, (1 << window) - 1, (1 << window) // 2,
               (1 << window) // 2 - 1]
    words = []
    for v in targets:
        x = min(q - 1, (v * q + (1 << (window - 1))) >> window)
        words.extend([x, max(0, x - 1), min(q - 1, x + 1)])
    return words


def unit_script(outdir, name, full):
    s = Script(outdir, 5, name)
    p = Prime(prime_near(1 << 31))
    small = Prime(prime_near((1 << 20) + (40 << 17)))
    logn = 10

    s.load(0, logn, s.random_limb(logn, p.q))
    s.load(1, logn, s.random_limb(logn, p.q))
    s.load(2, logn, s.random_limb(logn, p.q))
    s.load(3, logn, s.random_limb(logn, small.q))
    s.emit(C_STALL, 20, 20, 6)

    # ROUNDED DIVISION
    s.run("RDIV", p, logn, 20, 0, imm=s.rng.randrange(1 << 32))
    s.run("RDIV", p, logn, 21, 0, imm=2048)
    s.run("RDIV", p, logn, 22, 0, imm=MASK)
    s.run("RDIV", small, logn, 23, 3, imm=s.rng.randrange(1 << 32))
    s.run("RDIV", p, logn, 24, 0, cnt=2, imm=p.q - 1)
    if full:
        s.run("RDIV", p, logn, 27, 1, imm=0)
        s.run("RDIV", p, logn, 28, 1, imm=p.q)

    # QUOTIENT AND REMAINDER
    s.run("QREM", p, logn, 30, 0, cnt=1, imm=s.rng.randrange(1 << 32))
    s.run("QREM", small, logn, 32, 3, cnt=1, imm=MASK)
    if full:
        s.run("QREM", p, logn, 34, 1, cnt=1, imm=12345)

    # GADGET DECOMPOSITION: every level count from 1 to 4, several bases, digit boundaries
    cases = [(10, 1), (4, 2), (7, 3), (5, 4), (1, 4)]
    if full:
        cases += [(21, 1), (8, 3), (10, 3), (6, 4), (3, 8)]
    dst = 40
    for index, (base_log, levels) in enumerate(cases):
        h = 200 + index
        s.load(h, logn, s.random_limb(logn, p.q, boundary_words(p.q, base_log, levels)))
        s.run("DECOMP", p, logn, dst, h, cnt=levels - 1, imm=gadget(base_log, levels))
        dst += levels
    h = 220
    s.load(h, logn, s.random_limb(logn, small.q, boundary_words(small.q, 6, 3)))
    s.run("DECOMP", small, logn, 100, h, cnt=2, imm=gadget(6, 3))

    # A LARGER DEGREE AND OPERATIONS IN FLIGHT TOGETHER
    if full:
        s.load(4, 11, s.random_limb(11, p.q))
        s.run("DECOMP", p, 11, 130, 4, cnt=1, imm=gadget(9, 2))
    limbs_a, _ = s.model("RDIV", p, logn, 140, 1, imm=77777)
    first = s.issue("RDIV", p, logn, 140, 1, imm=77777)
    limbs_b, _ = s.model("DECOMP", p, logn, 142, 2, cnt=1, imm=gadget(8, 2))
    second = s.issue("DECOMP", p, logn, 142, 2, cnt=1, imm=gadget(8, 2))
    s.emit(C_WAIT, first, ST_CLEAN)
    s.emit(C_WAIT, second, ST_CLEAN)
    s.check(140)
    s.check(142)
    s.check(143)

    # POISONED LANES
    poisoned = list(s.limbs[2])
    for i in (5, 6, 513, 1000):
        poisoned[i] |= POISON
    s.load(5, logn, poisoned)
    s.run("QREM", p, logn, 150, 5, cnt=1, imm=99991)
    s.run("DECOMP", p, logn, 152, 5, cnt=1, imm=gadget(5, 2))

    # FORCED RESIDUE FAILURES AND REISSUE
    # Each upset flips one bit of the first live word to reach the register. Points 0-31 are the
    # quotient estimate, 32-64 the remainder, 65-77 k, 78-110 the reduced quotient, 111-142 the
    # digit field and 143-174 the signed digit.
    faults = [("QREM", 3, 1, 99991), ("RDIV", 80, 0, 5555), ("DECOMP", 120, 1, gadget(5, 2)),
              ("DECOMP", 150, 1, gadget(5, 2))]
    if not full:
        faults = [faults[0], faults[2]]
    for op, select, cnt, imm in faults:
        for limb in range(cnt + 1):
            s.handle(160 + limb, logn)
        tag = s.issue(op, p, logn, 160, 0, cnt=cnt, imm=imm)
        s.emit(C_FAULT, 1, select, 40)
        s.emit(C_WAIT, tag, ST_RESIDUE)
        s.model(op, p, logn, 160, 0, cnt=cnt, imm=imm)
        s.issue(op, p, logn, 160, 0, cnt=cnt, imm=imm, tag=tag, retry=1)
        s.emit(C_WAIT, tag, ST_CLEAN)
        for limb in range(cnt + 1):
            s.check(160 + limb)

    # UPSET CONSTANTS AND REISSUE
    # A field of the micro-operation is flipped after its residue was formed, which stands for an
    # upset anywhere between the expander and the unit. The slot registers are flipped in place
    # while rows stream.
    rdiv_imm = 5555
    decomp_imm = gadget(5, 2)
    upsets = [(U_UOP_Q, 30, "RDIV"), (U_UOP_IMM, 9, "RDIV"), (U_UOP_MU, 40, "QREM"),
              (U_UOP_IMM, 1, "DECOMP"), (U_Q, 30, "RDIV"), (U_Q_RES, 6, "QREM"),
              (U_MU, 43, "RDIV"), (U_MU_RES, 0, "RDIV"), (U_IMM, 2, "RDIV"),
              (U_IMM_RES, 3, "QREM"), (U_BASE_LOG, 1, "DECOMP"), (U_LEVELS, 0, "DECOMP"),
              (U_WINDOW, 2, "DECOMP"), (U_HALF, 4, "RDIV"), (U_IMM_EFF, 5, "RDIV"),
              (U_IMM_EFF, 0, "QREM")]
    if full:
        upsets += [(U_UOP_Q, 0, "DECOMP"), (U_Q, 0, "QREM"), (U_MU, 0, "QREM"),
                   (U_IMM, 31, "QREM"), (U_HALF, 30, "DECOMP")]
    for target, bit, op in upsets:
        cnt = 1 if op != "RDIV" else 0
        imm = decomp_imm if op == "DECOMP" else rdiv_imm
        for limb in range(cnt + 1):
            s.handle(160 + limb, logn)
        if target in U_FIELDS:
            s.emit(C_UPSET, target, bit, 0)
        tag = s.issue(op, p, logn, 160, 0, cnt=cnt, imm=imm)
        if target not in U_FIELDS:
            s.emit(C_UPSET, target, bit, 20)
        s.emit(C_WAIT, tag, ST_RESIDUE)
        s.model(op, p, logn, 160, 0, cnt=cnt, imm=imm)
        s.issue(op, p, logn, 160, 0, cnt=cnt, imm=imm, tag=tag, retry=1)
        s.emit(C_WAIT, tag, ST_CLEAN)
        for limb in range(cnt + 1):
            s.check(160 + limb)

    # WRITE-PORT ERROR AND REISSUE
    s.handle(170, logn)
    tag = s.issue("RDIV", p, logn, 170, 1, imm=31337)
    s.emit(C_WRERR, 9)
    s.emit(C_WAIT, tag, ST_RESIDUE)
    s.model("RDIV", p, logn, 170, 1, imm=31337)
    s.issue("RDIV", p, logn, 170, 1, imm=31337, tag=tag, retry=1)
    s.emit(C_WAIT, tag, ST_CLEAN)
    s.check(170)

    # TRANSLATION ERROR AND PARAMETERS THE UNIT REFUSES
    s.handle(171, logn)
    tag = s.issue("RDIV", p, logn, 171, 1, imm=3)
    s.emit(C_XERR, 1)
    s.emit(C_WAIT, tag, ST_UNCORR)
    for op, cnt, imm in (("DECOMP", 2, gadget(4, 2)), ("DECOMP", 0, gadget(0, 1)),
                         ("DECOMP", 3, gadget(8, 4)), ("DECOMP", 0, gadget(22, 1)),
                         ("QREM", 0, 5)):
        tag = s.issue(op, p, logn, 172, 0, cnt=cnt, imm=imm)
        s.emit(C_WAIT, tag, ST_UNCORR)

    # KILL: running decomposition of context 2, then context 3 runs clean
    for h in range(180, 184):
        s.handle(h, logn)
    killed = s.issue("DECOMP", p, logn, 180, 0, cnt=3, imm=gadget(5, 4), ctx=2)
    s.model("RDIV", p, logn, 186, 1, imm=424242)
    other = s.issue("RDIV", p, logn, 186, 1, imm=424242, ctx=3)
    s.emit(C_KILL, 2, 150)
    s.emit(C_WAIT, killed, ST_ABORTED)
    s.emit(C_WAIT, other, ST_CLEAN)
    s.check(186)

    # RESET IN MID-OPERATION, THEN AN ACCESS RIGHT AFTER IT
    s.handle(190, logn)
    s.handle(191, logn)
    s.issue("QREM", p, logn, 190, 0, cnt=1, imm=271828)
    s.emit(C_RESET, 100)
    s.run("QREM", p, logn, 190, 0, cnt=1, imm=271828)

    # HEAVY STALLS
    s.emit(C_STALL, 60, 60, 20)
    s.run("DECOMP", p, logn, 192, 1, cnt=1, imm=gadget(11, 2))
    s.emit(C_STALL, 0, 0, 1)
    s.run("RDIV", p, logn, 195, 2, imm=1 << 31)
    s.save()


if __name__ == "__main__":
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    unit_script(out, "script", True)
    unit_script(out, "short", False)
