import os

import lmfmodel as m
from lmfmodel import bench as b
from lmfmodel import command as cmd

# TEST SEQUENCES
# A loop count is a signed 8-bit constant plus up to 3 V, so the long runs take 3V entries with V
# from immediate 1. Handles h0 + i of the FREE loop are never mapped.
NOP_SEQ = 40
FREE_SEQ = 41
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
def halted_run(bench, contexts, params, param_addr, seq, variable, number, first_mark):
    release, last, span = first_mark, first_mark + 1, first_mark + 2
    jobs = []
    for ctx in contexts:
        ctx.begin(number + ctx.index, params, param_addr=param_addr)
        held = ctx.tail
        ctx.add(cmd.procedure(cmd.DESC_MOD_LOWER, seq, (0,), imm1=variable << 16))
        jobs.append(ctx.end())
        bench.line(f"doorbell {ctx.index} {held}")
    for ctx in contexts:
        bench.poll(ctx.reg("CTX_STATUS"), 0x7, b.STATE["RUN"])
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
