import os

import lmfmodel as m
from lmfmodel import bench as b
from lmfmodel import command as cmd

# TEST SEQUENCES
# A loop count is a signed 8-bit constant plus up to 3 V, so the long runs take 3V entries with V
# from immediate 1. Handles h0 + i of the FREE loop are never mapped. The mix sequences free each
# destination just before writing it again, so such a FREE unmaps a version once its handle was
# loaded ahead of the run. Handles h0 + 8 + j of the 16-lane mix are never mapped.
NOP_SEQ = 40
FREE_SEQ = 41
MIX_SEQ = 42
MIX_16_SEQ = 43
SEQUENCES = f"""
sequence MOD_LOWER {NOP_SEQ}
  variable imm1.b2
  loop i 3V
    NOP
  end
end
sequence MOD_LOWER {FREE_SEQ}
  variable imm1.b2
  loop i 3V
    FREE dst=h0+i
  end
end
sequence MOD_LOWER {MIX_SEQ}
  variable imm1.b2
  loop i V
    ADD   dst=h0+2  src0=h0  src1=h0+1
    FREE  dst=h0+4
    MONO  dst=h0+4  src0=h0  imm=37
    FREE  dst=h0+3
    NEG   dst=h0+3  src0=h0+1
    FREE  dst=h0+5
    MONO  dst=h0+5  src0=h0+1  imm=101
    NOP
    FREE  dst=h0+6
    ADD   dst=h0+6  src0=h0  src1=h0
    NOP
    FREE  dst=h0+7
    MONO  dst=h0+7  src0=h0  imm=125
    NOP
    NOP
    NOP
  end
end
sequence MOD_LOWER {MIX_16_SEQ}
  variable imm1.b2
  loop i V
    ADD   dst=h0+2  src0=h0  src1=h0+1
    FREE  dst=h0+4
    MONO  dst=h0+4  src0=h0  imm=37
    loop j 31
      FREE  dst=h0+8+j
      NOP
      NOP
      NOP
    end
    NOP
  end
end
"""
LONG_V = 85
SHORT_V = 1


def expander_rate(contexts):
    """Cycles per micro-operation of one context, from the expander's pick rules."""
    return max(8, contexts)


def store_image(bench):
    seqasm, folder = cmd.load_seqasm()
    sequences = []
    for name in sorted(os.listdir(folder)):
        if name.endswith(".seq"):
            with open(os.path.join(folder, name)) as handle:
                sequences += seqasm.parse(handle.read(), name)
    sequences += seqasm.parse(SEQUENCES, "dispatch")
    image = seqasm.assemble(sequences)
    with open(os.path.join(bench.outdir, "microcode.txt"), "w") as handle:
        for index, value in sorted(image.items()):
            handle.write(f"{b.SEQ_WINDOW + 4 * index:04x} {value:08x}\n")
    bench.line("seqstore microcode.txt")
    bench.expander = cmd.Expander(image, bench.lanes)


# RELEASE OF HALTED CONTEXTS
# Every context is admitted with its JOB_BEGIN alone and then halted. Its command and JOB_END are
# rung while it is halted, so one write of HALT = 0 starts all of them in the same cycle. A run is
# timed from that write to the address of the last record.
# A preload (descriptors run ahead of the halt) is rung with the JOB_BEGIN and has finished on
# the data master before the halt is written, so it falls outside the timed run.
def halted_run(bench, contexts, params, param_addr, seq, variable, number, first_mark,
               preload=()):
    release, last, span = first_mark, first_mark + 1, first_mark + 2
    jobs = []
    for ctx in contexts:
        ctx.begin(number + ctx.index, params, param_addr=param_addr)
        for descriptor in preload:
            ctx.add(descriptor)
        held = ctx.tail
        ctx.add(cmd.procedure(cmd.DESC_MOD_LOWER, seq, (0,), imm1=variable << 16))
        jobs.append(ctx.end())
        bench.line(f"doorbell {ctx.index} {held}")
    for ctx in contexts:
        bench.poll(ctx.reg("CTX_STATUS"), 0x7, b.STATE["RUN"])
    if preload:
        bench.line("idle data 100 100000")
    halt = sum(1 << ctx.index for ctx in contexts)
    bench.write(b.HALT, halt)
    for ctx in contexts:
        bench.poll(ctx.reg("CTX_STATUS"), 0x8, 0x8)
        ctx.doorbell()

    bench.write(b.HALT, 0)
    bench.line(f"mark {release} write")
    for k, (ctx, job) in enumerate(zip(contexts, jobs)):
        ctx.wait_record(job.record, timeout=100000)
        bench.line(f"mark {last} {'latest' if k else 'record'}")
    bench.line(f"span {span} {last} {release}")
    return span


# DISPATCH RATE
# Each variant runs once with 3 * 85 operations per context and once with 3, and the difference of
# the two runs is held to the expander's rate over the 252 extra operations of every context. One
# round-robin pass is allowed on top, for the phase of the picks at the start and the end.
def dispatch_rate_case(outdir, variants, seed):
    lanes, pages, degree, logn = 16, 256, 1024, 10
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    bench.start()
    store_image(bench)
    bench.line("latency data 20 20")

    q = m.ntt_primes(31, degree)[0]
    params = cmd.ParamSet(logn, [bench.prime(q, m.primitive_root_2n(q, degree), degree)])
    param_addr = bench.param_block(params)
    rings = [bench.context(c) for c in range(16)]
    extra = 3 * (LONG_V - SHORT_V)

    for index, (name, seq, count) in enumerate(variants):
        contexts = rings[:count]
        number = 0xF000 + 0x100 * index
        long_run = halted_run(bench, contexts, params, param_addr, seq, LONG_V, number, 0)
        short_run = halted_run(bench, contexts, params, param_addr, seq, SHORT_V, number + 0x80, 3)
        rate = expander_rate(count)
        bench.line(f"rate dispatch_{name} {long_run} {short_run} {extra} {rate} {rate}")

    bench.read(b.ERRLOG_STATUS, 0)
    bench.read(b.HALT, 0)
    bench.save()
    print(", ".join(f"{name}: {count} contexts, {expander_rate(count)} cycles per operation"
                    for name, _, count in variants))


# UNIT LOADS OF A MIX
# One pass of a sequence body per context, each context dispatching one micro-operation every
# 8 cycles. A one-limb operation streams its rows through its unit once, so the arithmetic and
# permutation units are loaded in rows per cycle against their one row per cycle. The memory
# manager steps follow the binding rates of the specification's expansion section: one bind step
# per source and destination limb, one retire step per limb, and one drop step for a destination
# (FREE included) that replaces a mapped version.
UNIT_OF = {"ADD": "mau", "NEG": "mau", "MONO": "perm"}


def mix_loads(micros, mapped, contexts, rows):
    mapped = set(mapped)
    cycles = expander_rate(contexts) * len(micros)
    work = {"mau": 0, "perm": 0, "mmu": 0}
    for micro in micros:
        name = micro.name
        if name == "NOP":
            continue
        usage = cmd.USAGE[name]
        limbs = micro.cnt + 1
        targets = set(range(micro.dst, micro.dst + limbs))
        sources = limbs * len(usage.sources) + len(usage.single_sources)
        work["mmu"] += 2 * (sources + limbs) + len(targets & mapped)
        if name == "FREE":
            mapped -= targets
            continue
        work[UNIT_OF[name]] += rows * limbs
        mapped |= targets
    return {name: contexts * value / cycles for name, value in work.items()}


MIX_CASES = {
    256: dict(pages=2048, seq=MIX_SEQ, loaded=8, long_v=16, short_v=1),
    16: dict(pages=2048, seq=MIX_16_SEQ, loaded=5, long_v=4, short_v=1),
}


# DISPATCH RATE OF OPERATIONS ON LIMBS
# Eight contexts run the mix sequence of their lane count at N = 1,024, where one limb is
# 1,024 / LANES rows, and are released together as in the dispatch rate case. The arithmetic and
# permutation units each stay at or below three quarters of a row per cycle, the NTT, scaling and
# DMA units are not used, and FREEs take no unit, so no unit can hold a context below one
# micro-operation every 8 cycles. The memory manager's load is printed beside them.
def dispatch_mix_case(outdir, lanes, seed):
    setup = MIX_CASES[lanes]
    pages, degree, logn = setup["pages"], 1024, 10
    rows = degree // lanes
    limb = 4 * degree
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    bench.start()
    store_image(bench)
    bench.line("latency data 20 20")

    q = m.ntt_primes(31, degree)[0]
    params = cmd.ParamSet(logn, [bench.prime(q, m.primitive_root_2n(q, degree), degree)])
    param_addr = bench.param_block(params)
    inputs = bench.put_limbs(bench.random_limbs(setup["loaded"], degree, q))
    preload = [cmd.load(0, inputs, logn, cnt=setup["loaded"] - 1, stride=limb)]
    contexts = [bench.context(c) for c in range(8)]
    one_pass = cmd.procedure(cmd.DESC_MOD_LOWER, setup["seq"], (0,), imm1=1 << 16)
    body = bench.expander.expand(one_pass, params, contexts[0].read_window,
                                 contexts[0].write_window)
    loads = mix_loads(body, range(setup["loaded"]), len(contexts), rows)
    rate = expander_rate(len(contexts))

    # RESULT OF TWO PASSES
    ctx = contexts[0]
    output = bench.buffer(8 * limb, output=True)
    ctx.begin(0xF800, params, param_addr=param_addr)
    for descriptor in preload:
        ctx.add(descriptor)
    ctx.add(cmd.procedure(cmd.DESC_MOD_LOWER, setup["seq"], (0,), imm1=2 << 16))
    ctx.add(cmd.store(0, output, logn, cnt=setup["loaded"] - 1, stride=limb))
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record, timeout=200000)
    bench.compare([(output, setup["loaded"] * limb)])

    # TIMED RUNS
    extra = len(body) * (setup["long_v"] - setup["short_v"])
    long_run = halted_run(bench, contexts, params, param_addr, setup["seq"], setup["long_v"],
                          0xF900, 0, preload)
    short_run = halted_run(bench, contexts, params, param_addr, setup["seq"], setup["short_v"],
                           0xFA00, 3, preload)
    bench.line(f"rate dispatch_mix_{lanes} {long_run} {short_run} {extra} {rate} {rate}")

    bench.read(b.ERRLOG_STATUS, 0)
    bench.read(b.HALT, 0)
    bench.save()
    with_limbs = sum(micro.name != "NOP" for micro in body)
    print(f"{lanes} lanes, {rows} rows a limb, {len(body)} operations a pass ({with_limbs} with "
          f"limbs to bind), {extra} timed per context, peak {job.peak} pages")
    print(f"arithmetic unit {loads['mau']:.3f} and permutation unit {loads['perm']:.3f} rows per "
          f"cycle, memory manager {loads['mmu']:.3f} steps per cycle")
    paced = rate * max(1.0, loads["mmu"])
    print(f"limit {rate} cycles per operation per context, {paced:.2f} if the memory manager's "
          f"steps set the pace")
