#!/usr/bin/env python3
import os
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "sw"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import seqasm  # noqa: E402
from lmfmodel.primes import ntt_primes  # noqa: E402

MASK32 = (1 << 32) - 1
EXPECT_DEPTH = 2048  # EXP_DEPTH of tb_cmd
WINDOW = 0x8000

# descriptor opcodes
D_JOB_END, D_FENCE, D_FREE, D_LOAD, D_STORE, D_UOP = 0x02, 0x03, 0x04, 0x05, 0x06, 0x07
D_CMULT, D_ROTATE, D_CMUX, D_EXT_PRODUCT = 0x10, 0x11, 0x16, 0x17
DIRECT = {D_JOB_END, D_FENCE, D_FREE, D_LOAD, D_STORE, D_UOP}

# micro-operation opcodes
OP = dict(NOP=0x00, FENCE=0x01, FREE=0x02, JOB_END=0x03, ADD=0x10, SUB=0x11, NEG=0x12, MUL=0x13,
          SMUL=0x14, MAC=0x15, BCONV=0x16, COPY=0x17, SADD=0x18, MAC_BROADCAST=0x19,
          NTT_FWD=0x20, NTT_INV=0x21, AUTO_EVAL=0x30, AUTO_COEF=0x31, MONO=0x32, MONO_SUB=0x33,
          EXTRACT=0x34, MONO_INDIRECT=0x35, MONO_SUB_INDIRECT=0x36, DECOMP=0x40,
          RDIV=0x41, QREM=0x42, LOAD=0x50, STORE=0x51, KEY_LOAD=0x60)

# fault codes
F_NONE, F_OPCODE, F_HANDLE, F_PARAM, F_ADDR, F_CTRL_ECC = 0x00, 0x06, 0x07, 0x08, 0x0A, 0x0C

# micro-operation fields: name -> (lsb, width)
UOP_FIELDS = dict(CTX=(0, 4), OP=(4, 8), CNT=(12, 3), LOGN=(15, 5), DST=(20, 8), SRC0=(28, 8),
                  SRC1=(36, 8), SRC2=(44, 8), PIDX=(52, 4), Q=(56, 32), QINV=(88, 32),
                  MU=(120, 64), CNST=(184, 32), IMM=(216, 32), ADDR=(248, 48), STRIDE=(296, 32),
                  QRES=(328, 7), MRES=(335, 7), CRES=(342, 7), IRES=(349, 7))
UOP_HEX = 89
# each constant travels with its residue modulo 127
RESIDUE_OF = dict(QRES="Q", MRES="MU", CRES="CNST", IRES="IMM")


def pack_uop(fields):
    value = 0
    fields = dict(fields)
    for residue, name in RESIDUE_OF.items():
        fields[residue] = fields.get(name, 0) % 127
    for name, field_value in fields.items():
        lsb, width = UOP_FIELDS[name]
        assert 0 <= field_value < (1 << width), (name, field_value)
        value |= field_value << lsb
    return value


# operand use per opcode: limb operation, (dst, src0, src1, src2) as None, "one" or "run",
# immediate, constant, host window ("read", "write" or None), twiddle table, base conversion
def use(limb=True, dst="run", src0="run", src1=None, src2=None, imm=False, cnst=False, host=None,
        twiddle=False, bconv=False):
    return dict(limb=limb, handles=(dst, src0, src1, src2), imm=imm, cnst=cnst, host=host,
                twiddle=twiddle, bconv=bconv)


USE = {
    OP["NOP"]: use(limb=False, dst=None, src0=None),
    OP["FENCE"]: use(limb=False, dst=None, src0=None),
    OP["JOB_END"]: use(limb=False, dst=None, src0=None),
    OP["FREE"]: use(limb=False, src0=None),
    OP["ADD"]: use(src1="run"), OP["SUB"]: use(src1="run"), OP["MUL"]: use(src1="run"),
    OP["NEG"]: use(), OP["COPY"]: use(),
    OP["SMUL"]: use(cnst=True), OP["SADD"]: use(cnst=True),
    OP["MAC"]: use(src1="run", src2="run"),
    OP["MAC_BROADCAST"]: use(src0="one", src1="run", src2="run", imm=True),
    OP["BCONV"]: use(dst="one", src0="one", src2="one", imm=True, cnst=True, bconv=True),
    OP["NTT_FWD"]: use(twiddle=True), OP["NTT_INV"]: use(twiddle=True),
    OP["AUTO_EVAL"]: use(imm=True), OP["AUTO_COEF"]: use(imm=True), OP["MONO"]: use(imm=True),
    OP["MONO_SUB"]: use(imm=True), OP["RDIV"]: use(imm=True),
    OP["EXTRACT"]: use(dst="one", src0="one", imm=True),
    OP["MONO_INDIRECT"]: use(src1="one", imm=True),
    OP["MONO_SUB_INDIRECT"]: use(src1="one", imm=True),
    OP["DECOMP"]: use(src0="one", imm=True), OP["QREM"]: use(src0="one", imm=True),
    OP["LOAD"]: use(src0=None, host="read"), OP["KEY_LOAD"]: use(src0=None, host="read"),
    OP["STORE"]: use(dst=None, host="write"),
}


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def table_beats(logn, lane_log=8):
    """Twiddle table length in beats, by the table layout of the NTT section."""
    count = (logn + 1) // 2
    stages = [logn - 1 if (logn % 2 and k == count - 1) else 2 * k for k in range(count)]
    beats, classes = 1, []
    for stage in stages:
        cls = min(stage, lane_log)
        if cls not in classes:
            classes.append(cls)
            beats += 2 * max(1, (1 << cls) // 16)
    for stage in stages:
        beats += max(1, (1 << max(0, stage - lane_log)) // 8)
    return beats


class Job:
    """A context's parameter block and windows."""

    def __init__(self, ctx, logn, primes, base_log, levels, rng):
        self.ctx = ctx
        self.logn = logn
        self.count = primes
        self.base_log = base_log
        self.levels = levels
        self.read_base = 0x0A0000000000 + ctx * 0x01000000
        self.read_limit = self.read_base + 0x00800000
        self.write_base = self.read_limit
        self.write_limit = self.write_base + 0x00400000
        n = 1 << logn
        self.primes = []
        for q in ntt_primes(31, n, primes):
            self.primes.append(dict(
                q=q, qinv=(-pow(q, -1, 1 << 32)) & MASK32, mu=(1 << 64) // q,
                r2=(1 << 64) % q, ninv=pow(n, -1, q) * (1 << 32) % q,
                twf=self.read_base + 0x700000 + rng.randrange(0, 0x100) * 64,
                twi=self.read_base + 0x780000 + rng.randrange(0, 0x100) * 64))

    def beats(self):
        header = [self.logn, self.count, self.base_log, self.levels] + [0] * 12
        out = [(0, header)]
        for index, p in enumerate(self.primes):
            words = [p["q"], p["qinv"], p["mu"] & MASK32, p["mu"] >> 32, p["r2"], p["ninv"],
                     p["twf"] & MASK32, p["twf"] >> 32, p["twi"] & MASK32, p["twi"] >> 32]
            out.append((index + 1, words + [0xDEAD0000 + index] * 6))
        return out


def words_to_int(words):
    return sum((w & MASK32) << (32 * i) for i, w in enumerate(words))


def direct_desc(opcode, op=0, cnt=0, logn=0, pidx=0, dst=0, src0=0, src1=0, src2=0, cnst=0,
                imm=0, addr=0, stride=0, filler=0):
    words = [opcode, op | cnt << 8 | logn << 16 | pidx << 24,
             dst | src0 << 8 | src1 << 16 | src2 << 24, cnst, imm, addr & MASK32, addr >> 32,
             stride] + [filler] * 8
    return words


def proc_desc(opcode, seq, hbases, addr0=0, stride0=0, addr1=0, stride1=0, imm0=0, imm1=0):
    hb = list(hbases) + [0] * (8 - len(hbases))
    words = [opcode, seq, hb[0] | hb[1] << 8 | hb[2] << 16 | hb[3] << 24,
             hb[4] | hb[5] << 8 | hb[6] << 16 | hb[7] << 24, addr0 & MASK32, addr0 >> 32, stride0,
             addr1 & MASK32, addr1 >> 32, stride1, imm0, imm1, 0, 0, 0, 0]
    return words


def detail(fault, first, line, op):
    """Error log detail of a fault."""
    if fault == F_ADDR:
        return first & MASK32
    return line << 16 | op


# The reference expander is written from the sequence store section of the interface specification,
# and the external products are also written out directly from the algorithm and compared with it.
class Reference:

    def __init__(self, image):
        self.image = image  # word index -> value

    def word(self, index):
        return self.image.get(index, 0)

    def expand(self, job, desc):
        """Return (micro-operations as packed integers, fault code, fault detail)."""
        opcode = desc[0] & 0xFF
        out = []
        if opcode in DIRECT:
            fields = self.direct_fields(job, opcode, desc)
            uop, fault, first = self.finish(job, fields)
            return ([uop] if fault == F_NONE else []), fault, detail(fault, first, 0, fields["op"])
        if not 0x10 <= opcode <= 0x1B:
            return out, F_OPCODE, opcode
        seq = desc[1] & 0xFFFF
        entry = self.word(seq) if seq < 64 else 0
        line = entry & 0x3FF
        if not (seq < 64 and entry >> 31 and (entry >> 16) & 0xFF == opcode and line >= 8):
            return out, F_OPCODE, opcode
        header = [self.word(line * 8 + k) for k in range(8)]
        imm0, imm1 = desc[10], desc[11]
        if header[0] >> 12 & 1:
            base_log, levels = imm1 & 0x1F, (imm1 >> 8) & 0x1F
        else:
            base_log, levels = job.base_log, job.levels
        choices = [levels, job.count, (imm1 >> 16) & 0xFF, (imm1 >> 24) & 0xFF]
        variable = choices[(header[0] >> 8) & 3]
        bound = choices[(header[0] >> 10) & 3]
        gadget = levels << 8 | base_log
        tree = header[0] >> 13 & 1

        def seen(indices):
            """V as the entries see it. In a tree sequence it halves at every level of loop 1."""
            return max(1, variable >> (indices[1] + 1)) if tree else variable

        loops = []
        for k in range(3):
            w = header[1 + k]
            enabled = w >> 31 & 1
            count = sext(w >> 16, 8) + ((w >> 24) & 3) * variable
            if tree and k == 1:
                count = job.logn
            if enabled and not (tree and k > 0) and not 1 <= count <= 255:
                return out, F_PARAM, line << 16 | opcode
            loops.append(dict(enabled=enabled, first=w & 0xFF, last=(w >> 8) & 0xFF, count=count,
                              index=0))
        last_entry = header[0] & 0xFF
        hbases = [(desc[2 + k // 4] >> (8 * (k % 4))) & 0xFF for k in range(8)]
        pc = 0
        while True:
            words = [self.word((line + 1 + pc) * 8 + k) for k in range(8)]
            indices = [loop["index"] for loop in loops]
            fields = self.entry_fields(job, words, indices, seen(indices), gadget, hbases, desc,
                                       imm0, imm1)
            # a guarded PIDX (bit 20) or IMM (bit 21) not below the bound drops the entry unchecked
            dropped = (words[0] >> 20 & 1 and not 0 <= fields["pidx"] < bound) or \
                (words[0] >> 21 & 1 and fields["imm"] >= bound)
            if not dropped:
                uop, fault, first = self.finish(job, fields)
                if fault != F_NONE:
                    return out, fault, detail(fault, first, line + 1 + pc, fields["op"])
                out.append(uop)
            taken = False
            if tree:
                loops[2]["count"] = seen(indices)
            for loop in reversed(loops):
                if loop["enabled"] and loop["last"] == pc:
                    if loop["index"] < loop["count"] - 1:
                        loop["index"] += 1
                        pc = loop["first"]
                        taken = True
                        break
                    loop["index"] = 0
            if not taken:
                if pc == last_entry:
                    return out, F_NONE, 0
                pc += 1

    def direct_fields(self, job, opcode, desc):
        w1 = desc[1]
        op = {D_JOB_END: OP["JOB_END"], D_FENCE: OP["FENCE"], D_FREE: OP["FREE"],
              D_LOAD: OP["LOAD"], D_STORE: OP["STORE"]}.get(opcode, w1 & 0xFF)
        return dict(op=op, limbs=((w1 >> 8) & 7) + 1, logn=(w1 >> 16) & 0x1F,
                    pidx=(w1 >> 24) & 0xF,
                    handles=[(desc[2] >> (8 * k)) & 0xFF for k in range(4)], cnst_source="given",
                    cnst=desc[3], imm=desc[4], addr_base=desc[5] | (desc[6] & 0xFFFF) << 32,
                    stride=desc[7], addr_index=0, from_job_end=opcode == D_JOB_END)

    def entry_fields(self, job, words, indices, variable, gadget, hbases, desc, imm0, imm1):
        def expression(word):
            factors = indices + [variable]
            value = sext(word >> 4, 8)
            for k in range(4):
                value += sext(word >> (12 + 5 * k), 5) * factors[k]
            return word & 0xF, value

        def scalar(source):
            return {1: imm0, 2: imm1, 3: gadget}.get(source, 0)

        def shifted(source, value):
            """Sources 6 and 7 of PIDX and IMM: N >> value and 2^value + 1, five bits of value."""
            amount = value & 0x1F
            return (1 << job.logn) >> amount if source == 6 else ((1 << amount) + 1) & MASK32

        handles = []
        for k in range(4):
            source, value = expression(words[1 + k])
            handles.append((hbases[source] if source < 8 else 0) + value)
        psource, pvalue = expression(words[5])
        asource, avalue = expression(words[6])
        isource, ivalue = expression(words[7])
        if asource == 1:
            addr_base, stride = desc[4] | (desc[5] & 0xFFFF) << 32, desc[6]
        elif asource == 2:
            addr_base, stride = desc[7] | (desc[8] & 0xFFFF) << 32, desc[9]
        else:
            addr_base, stride = 0, 0
        csource = (words[0] >> 16) & 0xF
        return dict(op=words[0] & 0xFF,
                    limbs=((words[0] >> 8) & 0xF) + ((words[0] >> 12) & 3) * variable,
                    logn=job.logn,
                    pidx=shifted(psource, pvalue) if psource in (6, 7) else scalar(psource) + pvalue,
                    handles=handles, cnst_source={4: "ninv", 5: "r2"}.get(csource, "given"),
                    cnst=scalar(csource),
                    imm=(shifted(isource, ivalue) if isource in (6, 7)
                         else scalar(isource) + ivalue) & MASK32,
                    addr_base=addr_base, stride=stride, addr_index=avalue, from_job_end=False)

    def finish(self, job, f):
        op = f["op"]
        if op not in USE or (op == OP["JOB_END"] and not f["from_job_end"]):
            return None, F_OPCODE, 0
        u = USE[op]
        has_operands = u["handles"][0] is not None or u["handles"][1] is not None
        if has_operands and not 1 <= f["limbs"] <= 8:
            return None, F_PARAM, 0
        cnt = (f["limbs"] - 1) & 7
        if u["limb"] and (f["logn"] != job.logn or not 0 <= f["pidx"] < job.count):
            return None, F_PARAM, 0
        if u["bconv"] and (f["imm"] & 0xF) >= job.count:
            return None, F_PARAM, 0
        for kind, handle in zip(u["handles"], f["handles"]):
            if kind is None:
                continue
            if handle < 0 or handle + (cnt if kind == "run" else 0) > 255:
                return None, F_HANDLE, 0
        fields = dict(CTX=job.ctx, OP=op, CNT=cnt if has_operands else 0)
        for kind, name, handle in zip(u["handles"], ("DST", "SRC0", "SRC1", "SRC2"), f["handles"]):
            if kind is not None:
                fields[name] = handle
        if u["limb"]:
            prime = job.primes[f["pidx"]]
            fields.update(LOGN=job.logn, PIDX=f["pidx"], Q=prime["q"], QINV=prime["qinv"],
                          MU=prime["mu"])
        if u["twiddle"]:
            if op == OP["NTT_INV"]:
                fields["CNST"] = prime["ninv"]
        elif u["cnst"]:
            fields["CNST"] = {"ninv": prime["ninv"], "r2": prime["r2"]}.get(f["cnst_source"],
                                                                           f["cnst"])
        if u["imm"]:
            fields["IMM"] = f["imm"]
        if u["host"] or u["twiddle"]:
            if u["twiddle"]:
                first = prime["twi"] if op == OP["NTT_INV"] else prime["twf"]
                end = first + 64 * table_beats(job.logn)
                stride_ok = True
                base, limit = job.read_base, job.read_limit
            else:
                first = f["addr_base"] + f["stride"] * f["addr_index"]
                end = first + cnt * f["stride"] + 4 * (1 << job.logn)
                stride_ok = f["stride"] % 64 == 0
                fields["STRIDE"] = f["stride"]
                if u["host"] == "read":
                    base, limit = job.read_base, job.read_limit
                else:
                    base, limit = job.write_base, job.write_limit
            if first < 0 or first % 64 or not stride_ok or first < base or end > limit:
                return None, F_ADDR, first
            fields["ADDR"] = first
        return pack_uop(fields), F_NONE, 0


def ext_product_direct(job, hbases, addr0, stride0, prime_index):
    """The external product written out from the algorithm, independently of the microcode."""
    p = job.primes[prime_index]
    levels = job.levels
    gadget = levels << 8 | job.base_log
    digits = hbases[2] + 4
    common = dict(CTX=job.ctx, LOGN=job.logn, PIDX=prime_index, Q=p["q"], QINV=p["qinv"],
                  MU=p["mu"])
    ops = []
    for poly in range(2):
        ops.append(dict(common, OP=OP["DECOMP"], CNT=levels - 1, DST=digits + poly * levels,
                        SRC0=hbases[0] + poly, IMM=gadget))
    ops.append(dict(common, OP=OP["NTT_FWD"], CNT=2 * levels - 1, DST=digits, SRC0=digits,
                    ADDR=p["twf"]))
    for row in range(2 * levels):
        ops.append(dict(common, OP=OP["KEY_LOAD"], CNT=1, DST=hbases[2] + 2,
                        ADDR=addr0 + 2 * row * stride0, STRIDE=stride0))
        for column in range(2):
            if row == 0:
                ops.append(dict(common, OP=OP["MUL"], CNT=0, DST=hbases[2] + column, SRC0=digits,
                                SRC1=hbases[2] + 2 + column))
            else:
                ops.append(dict(common, OP=OP["MAC"], CNT=0, DST=hbases[2] + column,
                                SRC0=digits + row, SRC1=hbases[2] + 2 + column,
                                SRC2=hbases[2] + column))
    ops.append(dict(common, OP=OP["NTT_INV"], CNT=1, DST=hbases[1], SRC0=hbases[2], CNST=p["ninv"],
                    ADDR=p["twi"]))
    ops.append(dict(CTX=job.ctx, OP=OP["FREE"], CNT=3, DST=hbases[2]))
    ops.append(dict(CTX=job.ctx, OP=OP["FREE"], CNT=2 * levels - 1, DST=digits))
    return [pack_uop(op) for op in ops]


LOOP_TEST = """
sequence CMUX 40
  variable imm1.b2
  gadget imm1
  loop i 2
    SMUL      dst=h0+8i      src0=h1+i       cnst=imm0    pidx=imm0+i
    loop j V
      loop k 3
        MAC   dst=h2+4i+j    src0=h3+k+2j    src1=h4-k+10   src2=h2+4i+j   pidx=i
      end
    end
    NTT_FWD   dst=h6+i       src0=h6+i       limbs=V        pidx=imm0
  end
  LOAD        dst=h7+2V      limbs=V+1       addr=a1+3-V    pidx=imm0
  STORE       src0=h7        limbs=2         addr=a0+V      pidx=imm0
  DECOMP      dst=h5         src0=h5+1       limbs=2        imm=gadget+16   pidx=imm0
  BCONV       dst=h5         src0=h6         src2=h7        imm=imm1        cnst=ninv   pidx=imm0
  AUTO_EVAL   dst=10+V       src0=20         imm=imm0+3V-2  pidx=imm0
  SADD        dst=h0         src0=h0         cnst=r2        pidx=imm0
  FREE        dst=h1         limbs=V
end

sequence ROTATE 41
  variable imm1.b3
  loop i V-2
    NOP
    FENCE
  end
end

sequence KEYSWITCH 42
  variable imm1.b2
  bound imm1.b3
  loop i V+2
    SUB       dst=h0+i       src0=h1         src1=h1         pidx=i-1       guard=pidx
    BCONV     dst=h2         src0=h3+i       src2=h4         imm=8-i        pidx=0   guard=both  cnst=r2
    MUL       dst=h5+i       src0=h6         src1=h7         imm=i          pidx=imm0  guard=imm
    FREE      dst=h7+100                                      pidx=i-8       guard=pidx
  end
  NOP
end

sequence ROTATE 43
  variable imm1.b3
  tree
  loop i V-1
    MONO      dst=h0+i       src0=h1        imm=N>>(i)     pidx=imm0
  end
  loop k logN
    loop r V
      AUTO_COEF dst=h2+r     src0=h3+k      imm=2^(k+1)+1  pidx=N>>(20-k)
      MONO      dst=h4+r     src0=h5+V-1    imm=N>>(2V-1)  pidx=imm0
    end
  end
end
"""


class Script:
    def __init__(self, path):
        self.lines = []
        self.path = path
        self.expected = {}  # ctx -> count of expected micro-operations so far

    def add(self, *items):
        self.lines.append(" ".join(items))

    def write_reg(self, addr, value):
        self.add("S", f"{addr:04x}", f"{value:08x}")

    def read_reg(self, addr, value):
        self.add("R", f"{addr:04x}", f"{value:08x}")

    def job(self, job):
        for beat, words in job.beats():
            self.add("P", f"{job.ctx:x}", f"{beat:x}", f"{words_to_int(words):0128x}")
        self.add("N", f"{job.ctx:x}", f"{job.read_base:012x}", f"{job.read_limit:012x}",
                 f"{job.write_base:012x}", f"{job.write_limit:012x}")

    def command(self, job, reference, desc, expect_fault=None):
        self.add("D", f"{job.ctx:x}", f"{words_to_int(desc):0128x}")
        uops, fault, info = reference.expand(job, desc)
        for uop in uops:
            self.add("E", f"{job.ctx:x}", f"{uop:0{UOP_HEX}x}")
        self.expected[job.ctx] = self.expected.get(job.ctx, 0) + len(uops)
        assert self.expected[job.ctx] <= EXPECT_DEPTH, "testbench expect queue too short"
        if expect_fault is not None:
            assert fault == expect_fault, (job.ctx, hex(desc[0]), fault, expect_fault)
        if fault != F_NONE:
            self.add("F", f"{job.ctx:x}", f"{fault:02x}", f"{info:08x}")
        return uops, fault

    def save(self):
        self.add("Q")
        with open(self.path, "w") as handle:
            handle.write("\n".join(self.lines) + "\n")


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = random.Random(7)

    sequences = seqasm.parse((ROOT / "sw" / "microcode" / "ext_product.seq").read_text(),
                             "ext_product.seq")
    sequences += seqasm.parse(LOOP_TEST, "loop test")
    sequences += seqasm.parse((ROOT / "sw" / "microcode" / "pack.seq").read_text(), "pack.seq")
    image = seqasm.assemble(sequences)
    reference = Reference(image)
    script = Script(os.path.join(outdir, "script.txt"))

    # STORE WRITE AND READ BACK
    spare = [(line * 8 + column, rng.getrandbits(32)) for line in (900, 901, 1023)
             for column in range(8)]
    for index, value in sorted(image.items()) + spare:
        script.write_reg(WINDOW + 4 * index, value)
    for index, value in sorted(image.items()) + spare:
        script.read_reg(WINDOW + 4 * index, value)
    for slot, value in ((60, 0xFFFFFFFF), (61, 0x12345678)):
        script.write_reg(WINDOW + 4 * slot, value)
        script.read_reg(WINDOW + 4 * slot, value & 0x80FF03FF)
        script.write_reg(WINDOW + 4 * slot, 0)
        script.read_reg(WINDOW + 4 * slot, 0)
    script.read_reg(0x7FFC, 0)

    def job_for(ctx, logn=10, primes=3, base_log=7, levels=2):
        job = Job(ctx, logn, primes, base_log, levels, rng)
        script.job(job)
        return job

    # DIRECT COMMANDS
    script.add("M", "46", "0f")
    job = job_for(1, logn=10, primes=4)
    filler = 0x5A5A5A5A
    n = job.logn
    rb, wb = job.read_base, job.write_base
    direct = [
        direct_desc(D_LOAD, op=0xEE, cnt=2, logn=n, pidx=1, dst=17, src0=9, src1=8, src2=7,
                    cnst=5, imm=6, addr=rb + 0x1000, stride=0x2000, filler=filler),
        direct_desc(D_STORE, cnt=1, logn=n, pidx=3, dst=3, src0=40, addr=wb + 0x40, stride=0x1000),
        direct_desc(D_FENCE, op=0x55, cnt=3, logn=3, pidx=2, dst=1, imm=9),
        direct_desc(D_FREE, cnt=3, logn=n, dst=17, src0=4),
        direct_desc(D_UOP, op=OP["ADD"], cnt=7, logn=n, pidx=2, dst=100, src0=1, src1=50, src2=9,
                    cnst=3, imm=4, addr=0x40, stride=0x40),
        direct_desc(D_UOP, op=OP["MUL"], logn=n, dst=1, src0=2, src1=3),
        direct_desc(D_UOP, op=OP["SMUL"], cnt=4, logn=n, pidx=1, dst=10, src0=20, cnst=0x1234567),
        direct_desc(D_UOP, op=OP["SADD"], logn=n, dst=10, src0=20, cnst=77),
        direct_desc(D_UOP, op=OP["MAC"], cnt=2, logn=n, pidx=3, dst=10, src0=20, src1=30, src2=40),
        direct_desc(D_UOP, op=OP["BCONV"], cnt=5, logn=n, pidx=0, dst=255, src0=254, src1=3,
                    src2=253, imm=0x23, cnst=0x99),
        direct_desc(D_UOP, op=OP["NTT_FWD"], cnt=7, logn=n, pidx=2, dst=248, src0=200, cnst=4),
        direct_desc(D_UOP, op=OP["NTT_INV"], cnt=1, logn=n, pidx=3, dst=0, src0=1),
        direct_desc(D_UOP, op=OP["AUTO_EVAL"], cnt=1, logn=n, dst=5, src0=7, imm=5),
        direct_desc(D_UOP, op=OP["AUTO_COEF"], logn=n, dst=5, src0=7, imm=25),
        direct_desc(D_UOP, op=OP["MONO"], logn=n, dst=5, src0=7, imm=1000),
        direct_desc(D_UOP, op=OP["MONO_SUB"], logn=n, dst=5, src0=7, imm=2047),
        direct_desc(D_UOP, op=OP["EXTRACT"], cnt=6, logn=n, dst=255, src0=255, imm=12),
        direct_desc(D_UOP, op=OP["DECOMP"], cnt=3, logn=n, dst=60, src0=255, imm=0x0407),
        direct_desc(D_UOP, op=OP["RDIV"], cnt=2, logn=n, dst=60, src0=61, imm=3),
        direct_desc(D_UOP, op=OP["QREM"], cnt=1, logn=n, dst=254, src0=70, imm=3),
        direct_desc(D_UOP, op=OP["NEG"], logn=n, dst=1, src0=1),
        direct_desc(D_UOP, op=OP["SUB"], logn=n, dst=1, src0=1, src1=2),
        direct_desc(D_UOP, op=OP["COPY"], cnt=7, logn=n, dst=8, src0=16),
        direct_desc(D_UOP, op=OP["KEY_LOAD"], cnt=3, logn=n, pidx=1, dst=90, addr=rb + 0x8000,
                    stride=0x40000),
        direct_desc(D_UOP, op=OP["NOP"], cnt=5, logn=3, dst=9),
        direct_desc(D_UOP, op=OP["FENCE"], dst=9),
        direct_desc(D_UOP, op=OP["FREE"], cnt=1, dst=99),
        direct_desc(D_JOB_END, op=0x77, cnt=2, dst=3),
    ]
    for desc in direct:
        script.command(job, reference, desc, F_NONE)
    script.add("G")

    # EXTERNAL PRODUCTS AND THE LOOP TEST
    script.add("M", "50", "14")
    jobs = {}
    for ctx, logn, levels in ((2, 10, 2), (3, 11, 3)):
        job = job_for(ctx, logn=logn, primes=2, base_log=8, levels=levels)
        hb = [10, 10 if ctx == 3 else 20, 100]
        key, stride = job.read_base + 0x100000, 4 << logn
        uops, _ = script.command(job, reference,
                                 proc_desc(D_EXT_PRODUCT, 7, hb, key, stride, imm0=1), F_NONE)
        assert uops == ext_product_direct(job, hb, key, stride, 1), f"context {ctx}"
        assert len(uops) == 9 + 3 * (2 * levels - 1)
        script.command(job, reference, direct_desc(D_JOB_END), F_NONE)
        jobs[ctx] = job
    job = job_for(4, logn=12, primes=5, base_log=3, levels=1)
    imm1 = 0x00020301  # V = 2, gadget base log 1 and levels 3, BCONV source prime 1
    desc = proc_desc(D_CMUX, 40, [30, 40, 50, 60, 70, 80, 90, 100], job.write_base + 0x1000,
                     0x4000, job.read_base + 0x20000, 0x8000, imm0=1, imm1=imm1)
    uops, _ = script.command(job, reference, desc, F_NONE)
    assert len(uops) == 2 * (1 + 2 * 3 + 1) + 7
    script.command(job, reference, proc_desc(D_ROTATE, 41, [], imm1=3 << 24), F_NONE)
    script.command(job, reference, proc_desc(D_ROTATE, 41, [], imm1=5 << 24), F_NONE)

    # GUARDED ENTRIES
    # Each dropped entry would fault: PIDX of SUB, IMM of BCONV, the FREE handle.
    for variable, bound in ((4, 4), (1, 0), (6, 2)):
        guarded = proc_desc(0x12, 42, [10, 20, 30, 40, 50, 60, 70, 200], imm0=1,
                            imm1=bound << 24 | variable << 16)
        uops, _ = script.command(job, reference, guarded, F_NONE)
        assert len(uops) == {4: 10, 0: 1, 2: 6}[bound], len(uops)
    script.add("G")

    # TREE SEQUENCES
    # Sequence 43 reaches shifts past the degree and V halved from 65 down to 1. The packing
    # tree runs at two degrees.
    script.add("M", "50", "14")
    for ctx, logn, count in ((1, 10, 8), (2, 12, 5), (3, 11, 130)):
        job = job_for(ctx, logn=logn, primes=16, base_log=8, levels=3)
        uops, _ = script.command(job, reference,
                                 proc_desc(D_ROTATE, 43, [10, 20, 40, 30, 100, 60],
                                           imm0=3, imm1=count << 24), F_NONE)
        halved = [max(1, count >> k) for k in range(1, logn + 1)]
        assert len(uops) == count - 1 + 2 * sum(halved), (ctx, len(uops))
        script.command(job, reference, direct_desc(D_JOB_END), F_NONE)
    for ctx, logn, samples in ((4, 10, 8), (5, 11, 2), (6, 10, 32)):
        job = job_for(ctx, logn=logn, primes=2, base_log=8, levels=3)
        pack = proc_desc(0x1B, 24, [64, 128, 100, 200], job.read_base + 0x10000, 4 << logn,
                         imm0=1, imm1=samples << 16)
        uops, _ = script.command(job, reference, pack, F_NONE)
        assert len(uops) == 2 * samples + 21 * (samples - 1 + logn - samples.bit_length() + 1)
        script.command(job, reference, direct_desc(D_JOB_END), F_NONE)
    script.add("G")

    # ROUND ROBIN AMONG THREE CONTEXTS, THEN WITH CREDIT STALLS
    for mode in (("64", "64"), ("32", "03")):
        script.add("M", *mode)
        for ctx in (5, 6, 7):
            job = job_for(ctx, logn=10, primes=1, base_log=6, levels=3)
            hb = [ctx, ctx + 2, 128]
            key = job.read_base + 0x200000
            uops, _ = script.command(job, reference,
                                     proc_desc(D_EXT_PRODUCT, 7, hb, key, 0x1000, imm0=0), F_NONE)
            assert uops == ext_product_direct(job, hb, key, 0x1000, 0)
        if mode[1] == "64":
            script.add("O", "00e0")
        script.add("G")

    # ONE MICRO-OPERATION PER CYCLE FROM EIGHT CONTEXTS
    script.add("M", "64", "64")
    for ctx in range(8, 16):
        job = job_for(ctx, logn=10, primes=1, base_log=6, levels=4)
        hb = [ctx, ctx + 2, 128]
        script.command(job, reference, proc_desc(D_EXT_PRODUCT, 7, hb, job.read_base, 0x1000),
                       F_NONE)
    script.add("T", f"{90:x}")
    script.add("G")

    # BAD DESCRIPTORS
    script.add("M", "50", "28")
    jobs = {ctx: job_for(ctx, logn=10, primes=3, base_log=9, levels=2) for ctx in range(8, 16)}
    ok_load = dict(cnt=0, logn=10, pidx=0, dst=1, stride=0x1000)
    script.command(jobs[8], reference, direct_desc(D_LOAD, addr=jobs[8].read_base, **ok_load))
    script.command(jobs[8], reference, direct_desc(0x08), F_OPCODE)
    # taken and dropped while the context waits for its kill
    late = direct_desc(D_LOAD, addr=jobs[8].read_base, **ok_load)
    for _ in range(3):
        script.add("D", "8", f"{words_to_int(late):0128x}")
    script.command(jobs[9], reference, proc_desc(D_CMULT, 0, [1, 2, 3]), F_OPCODE)
    script.command(jobs[10], reference, direct_desc(D_UOP, op=0x1A, logn=10, dst=1, src0=2),
                   F_OPCODE)
    script.command(jobs[11], reference, direct_desc(D_UOP, op=OP["ADD"], cnt=3, logn=10, dst=254,
                                                    src0=1, src1=2), F_HANDLE)
    uops, _ = script.command(jobs[12], reference,
                             proc_desc(D_EXT_PRODUCT, 7, [1, 3, 250], jobs[12].read_base, 0x1000),
                             F_HANDLE)
    assert len(uops) == 1
    script.command(jobs[13], reference, direct_desc(D_LOAD, cnt=0, logn=11, dst=1,
                                                    addr=jobs[13].read_base), F_PARAM)
    script.command(jobs[14], reference, direct_desc(D_UOP, op=OP["MUL"], logn=10, pidx=3, dst=1,
                                                    src0=2, src1=3), F_PARAM)
    script.command(jobs[15], reference,
                   direct_desc(D_LOAD, cnt=3, logn=10, dst=1, stride=0x100000,
                               addr=jobs[15].read_limit - 3 * 0x100000 - 4096 + 64), F_ADDR)
    script.add("G")

    jobs = {ctx: job_for(ctx, logn=10, primes=3, base_log=9, levels=2) for ctx in range(8, 16)}
    for ctx in (1, 2, 3):
        jobs[ctx] = job_for(ctx, logn=10, primes=3, base_log=9, levels=5 if ctx == 2 else 2)
    script.command(jobs[8], reference, direct_desc(D_STORE, logn=10, src0=1, stride=0x1000,
                                                   addr=jobs[8].read_base), F_ADDR)
    uops, _ = script.command(jobs[9], reference,
                             proc_desc(D_EXT_PRODUCT, 7, [1, 3, 10], jobs[9].read_limit - 0x5000,
                                       0x1000), F_ADDR)
    assert len(uops) == 3 + 3 + 3 * 1, len(uops)
    tw_job = jobs[10]
    tw_job.primes[1]["twf"] = tw_job.read_limit - 64 * (table_beats(10) - 1)
    tw_job.primes[1]["twi"] = tw_job.read_limit - 64 * table_beats(10)
    script.job(tw_job)
    script.command(tw_job, reference, direct_desc(D_UOP, op=OP["NTT_INV"], logn=10, pidx=1,
                                                  dst=1, src0=2))
    script.command(tw_job, reference, direct_desc(D_UOP, op=OP["NTT_FWD"], logn=10, pidx=1,
                                                  dst=1, src0=2), F_ADDR)
    script.command(jobs[11], reference, proc_desc(D_EXT_PRODUCT, 40, [1, 2, 3]), F_OPCODE)
    script.command(jobs[12], reference, proc_desc(D_EXT_PRODUCT, 100, [1, 2, 3]), F_OPCODE)
    script.command(jobs[13], reference, proc_desc(D_ROTATE, 41, [], imm1=1 << 24), F_PARAM)
    script.command(jobs[14], reference, direct_desc(D_UOP, op=OP["JOB_END"]), F_OPCODE)
    script.command(jobs[15], reference, direct_desc(D_LOAD, logn=10, dst=1, stride=0x1000,
                                                    addr=jobs[15].read_base + 32), F_ADDR)
    script.command(jobs[1], reference, direct_desc(D_UOP, op=OP["BCONV"], logn=10, dst=1, src0=2,
                                                   src2=3, imm=3), F_PARAM)
    uops, _ = script.command(jobs[2], reference,
                             proc_desc(D_EXT_PRODUCT, 7, [1, 3, 10], jobs[2].read_base, 0x1000),
                             F_PARAM)
    assert len(uops) == 2
    script.command(jobs[3], reference, direct_desc(D_UOP, op=OP["KEY_LOAD"], cnt=7, logn=10,
                                                   dst=250, addr=jobs[3].read_base,
                                                   stride=0x1000), F_HANDLE)
    script.add("G")

    # CONTEXTS REUSED AFTER THEIR FAULT
    script.add("M", "50", "28")
    for ctx in (9, 12):
        job = job_for(ctx, logn=10, primes=1, base_log=9, levels=2)
        script.command(job, reference, proc_desc(D_EXT_PRODUCT, 7, [1, 3, 10], job.read_base,
                                                 0x1000), F_NONE)
        script.command(job, reference, direct_desc(D_JOB_END), F_NONE)
    script.add("G")

    # KILL IN MID-SEQUENCE
    script.add("M", "46", "05")
    job = job_for(4, logn=10, primes=1, base_log=6, levels=3)
    before = script.expected.get(4, 0)
    uops, _ = script.command(job, reference, proc_desc(D_EXT_PRODUCT, 7, [1, 3, 10],
                                                       job.read_base, 0x1000), F_NONE)
    script.add("K", "4", f"{before + 6:x}", f"{before + len(uops):x}")
    script.add("G")
    script.add("M", "50", "28")
    job = job_for(4, logn=10, primes=1, base_log=6, levels=3)
    script.command(job, reference, direct_desc(D_LOAD, logn=10, dst=3, stride=0x1000,
                                               addr=job.read_base), F_NONE)
    script.command(job, reference, direct_desc(D_JOB_END), F_NONE)
    script.add("G")

    # KILL BEHIND ANOTHER CONTEXT'S STALLED DISPATCH
    script.add("M", "64", "64")
    for ctx in (10, 11):
        job = job_for(ctx, logn=10, primes=1, base_log=6, levels=3)
        script.command(job, reference, proc_desc(D_EXT_PRODUCT, 7, [1, 3, 10], job.read_base,
                                                 0x1000), F_NONE)
        script.command(job, reference, direct_desc(D_JOB_END), F_NONE)
    script.add("B", "a", "b")
    script.add("G")

    # UPSETS IN THE SEQUENCE STORE AND THE PARAMETER SLOT
    script.add("M", "64", "64")
    entry40 = image[40] & 0x3FF
    entry7 = image[7] & 0x3FF
    script.add("X", "2", f"{entry7 + 4:x}", f"{1 << 5:010x}")
    script.read_reg(WINDOW + 4 * ((entry7 + 4) * 8 + 2), image[(entry7 + 4) * 8 + 2])
    job = job_for(5, logn=10, primes=2, base_log=6, levels=2)
    hb = [1, 3, 10]
    uops, _ = script.command(job, reference, proc_desc(D_EXT_PRODUCT, 7, hb, job.read_base, 0x1000),
                             F_NONE)
    assert uops == ext_product_direct(job, hb, job.read_base, 0x1000, 0)
    job = job_for(6, logn=12, primes=5, base_log=3, levels=1)
    script.add("X", "0", f"{entry40:x}", f"{3 << 30:010x}")
    script.add("D", "6", f"{words_to_int(desc):0128x}")
    script.add("F", "6", f"{F_CTRL_ECC:02x}", f"{entry40 << 16 | D_CMUX:08x}")
    job = job_for(7, logn=10, primes=3, base_log=6, levels=2)
    script.add("Y", "7", "2", "0", f"{(1 << 3) | (1 << 17):016x}")
    script.command(job, reference, direct_desc(D_UOP, op=OP["MUL"], logn=10, pidx=1, dst=1,
                                               src0=2, src1=3), F_NONE)
    script.add("D", "7", f"{words_to_int(direct_desc(D_UOP, op=OP['ADD'], logn=10, pidx=2, dst=1, src0=2, src1=3)):0128x}")
    script.add("F", "7", f"{F_CTRL_ECC:02x}", f"{OP['ADD']:08x}")
    # a double error in the line of an entry that its guard would drop
    entry42 = image[42] & 0x3FF
    job = job_for(4, logn=12, primes=5, base_log=3, levels=1)
    script.add("X", "0", f"{entry42 + 1:x}", f"{3 << 30:010x}")
    script.add("D", "4", f"{words_to_int(proc_desc(0x12, 42, [10, 20, 30, 40, 50, 60, 70, 200], imm0=1, imm1=4 << 24 | 4 << 16)):0128x}")
    script.add("F", "4", f"{F_CTRL_ECC:02x}", f"{(entry42 + 1) << 16 | OP['SUB']:08x}")
    script.add("G")

    # RESET IN MID-TRAFFIC
    script.add("M", "50", "28")
    job = job_for(3, logn=11, primes=2, base_log=8, levels=3)
    script.add("D", "3", f"{words_to_int(proc_desc(D_EXT_PRODUCT, 7, [1, 3, 20], job.read_base, 0x2000)):0128x}")
    script.add("Z", "1e", f"{WINDOW + 4 * 901 * 8:04x}", f"{spare[8][1]:08x}")
    for index, value in sorted(image.items())[:64]:
        script.write_reg(WINDOW + 4 * index, value)
    for ctx in (2, 3):
        job = job_for(ctx, logn=11, primes=2, base_log=8, levels=3)
        hb = [1, 3, 20]
        uops, _ = script.command(job, reference, proc_desc(D_EXT_PRODUCT, 7, hb, job.read_base,
                                                           0x2000), F_NONE)
        assert uops == ext_product_direct(job, hb, job.read_base, 0x2000, 0)
    script.add("G")

    # INDIRECT AND BROADCAST OPERANDS
    # SRC1 of the indirect monomials and SRC0 of MAC_BROADCAST name one handle, so they may sit at
    # the top of the handle space under a run of eight limbs, while the other operands may not.
    script.add("M", "50", "28")
    job = job_for(5, logn=11, primes=3, base_log=6, levels=2)
    for desc in (
        direct_desc(D_UOP, op=OP["MONO_INDIRECT"], cnt=1, logn=11, pidx=2, dst=5, src0=7, src1=255,
                    src2=9, cnst=3, imm=0x12345),
        direct_desc(D_UOP, op=OP["MONO_SUB_INDIRECT"], cnt=7, logn=11, dst=10, src0=20, src1=3,
                    imm=0xFFFFFFFF),
        direct_desc(D_UOP, op=OP["MAC_BROADCAST"], cnt=7, logn=11, pidx=1, dst=10, src0=255,
                    src1=30, src2=40, cnst=8, imm=4095),
        direct_desc(D_UOP, op=OP["MAC_BROADCAST"], logn=11, dst=1, src0=2, src1=3, src2=1, imm=0),
        direct_desc(D_JOB_END),
    ):
        script.command(job, reference, desc, F_NONE)
    job = job_for(6, logn=10, primes=3, base_log=6, levels=2)
    script.command(job, reference, direct_desc(D_UOP, op=OP["MAC_BROADCAST"], cnt=3, logn=10,
                                               dst=1, src0=2, src1=253, src2=20), F_HANDLE)
    job = job_for(7, logn=10, primes=3, base_log=6, levels=2)
    script.command(job, reference, direct_desc(D_UOP, op=OP["MONO_SUB_INDIRECT"], cnt=3, logn=10,
                                               dst=1, src0=253, src1=255), F_HANDLE)
    job = job_for(2, logn=10, primes=3, base_log=6, levels=2)
    script.command(job, reference, direct_desc(D_UOP, op=OP["MONO_INDIRECT"], logn=11, dst=1,
                                               src0=2, src1=3), F_PARAM)
    script.add("G")
    script.save()


if __name__ == "__main__":
    main()
