import lmfmodel as m
from lmfmodel import bench as b
from lmfmodel import ckks
from lmfmodel import command as cmd
from lmfmodel.twiddle import twiddle_table

import cases
import ckks_cases

# Fault codes that an upset may leave in a record: a second residue failure, or a word poisoned on
# its way to the scratchpad and read back.
UPSET_CODES = (1 << cmd.FAULT["RESIDUE"]) | (1 << cmd.FAULT["UNCORR"])


class CkksContext(ckks_cases.Setup):
    """The prime set, tables and secret of one CKKS context, inside a bench shared with others."""

    def __init__(self, bench, degree, prime_count):
        self.bench = bench
        self.degree = degree
        self.lanes = bench.lanes
        self.limb_bytes = 4 * degree
        self.primes = m.ntt_primes(31, degree, count=prime_count)
        self.roots = [m.primitive_root_2n(q, degree) for q in self.primes]
        entries = [bench.prime(q, psi, degree) for q, psi in zip(self.primes, self.roots)]
        self.params = cmd.ParamSet(degree.bit_length() - 1, entries)
        self.forward = [twiddle_table(q, degree, psi, self.lanes)
                        for q, psi in zip(self.primes, self.roots)]
        self.inverse = [twiddle_table(q, degree, psi, self.lanes, True)
                        for q, psi in zip(self.primes, self.roots)]
        self.secret = ckks.secret_key(bench.rng, degree)
        self.weight = sum(1 for x in self.secret if x)

    def key_slots(self, secret_from):
        levels = len(self.primes) - 1
        rows = ckks.switching_key(secret_from, self.secret, self.primes, self.roots, self.bench.rng,
                                  levels, 1)
        return ckks_cases.put_switching_key(self, rows)


def campaign_case(outdir, seed, upsets, contexts=12):
    """TFHE external products and CMUX, raw transform chains and CKKS rotations and rescales on
    separate contexts, rung in a random order, while the injector places its upsets."""
    lanes, pages, degree = 16, 2048, 1024
    limb = 4 * degree
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    rng = bench.rng
    bench.start(microcode=True)
    bench.line("latency data 8 200")
    bench.line("pressure data 70 60 70 60 60")
    bench.line("latency key 8 240")
    bench.line("pressure key 0 0 60 50 0")

    # TFHE
    stream = cases.TfheStream(bench, degree, base_log=7, levels=2, key_pool=True)

    # CKKS
    # Three primes, the last one special, as in the rotation and rescale tests at N = 1,024.
    scheme = CkksContext(bench, degree, 3)
    primes, roots = scheme.primes, scheme.roots

    def fresh_pairs(count):
        message = ckks.encode(scheme.slots(), 2.0 ** 30, degree)
        pairs = ckks.encrypt(message, scheme.secret, primes[:count], roots[:count], rng)
        return scheme.put_pairs(scheme.to_eval(pairs))

    galois = pow(5, 1 + seed % 3, 2 * degree)
    rotation_key = scheme.key_slots(ckks.automorph(scheme.secret, galois, degree))
    table = scheme.constant_limbs(ckks.conversion_table(primes, len(primes) - 1))
    half, rows = ckks.rescale_key(primes)
    rescale = scheme.constant_limbs([value for row in rows for value in row])

    def rotate_job(ctx, number):
        count = len(primes) - 1
        inputs = fresh_pairs(count)
        out = bench.buffer(2 * count * limb, output=True)
        ctx.begin(number, scheme.params)
        scheme.load_pairs(ctx, 4, inputs, count)
        ctx.add(cmd.rotate(4, 12, ckks_cases.SCRATCH, galois, rotation_key, limb, table, limb, 1,
                           count))
        scheme.store_pairs(ctx, 12, out, count)
        return ctx.end(), [(out, 2 * count * limb)]

    def rescale_job(ctx, number):
        count = len(primes)
        inputs = fresh_pairs(count)
        out = bench.buffer(2 * (count - 1) * limb, output=True)
        ctx.begin(number, scheme.params)
        scheme.load_pairs(ctx, 4, inputs, count)
        ctx.add(cmd.rescale(4, 4, ckks_cases.SCRATCH, count, rescale, limb, half))
        ctx.add(cmd.free(4 + 2 * (count - 1), cnt=1))
        scheme.store_pairs(ctx, 4, out, count - 1)
        return ctx.end(), [(out, 2 * (count - 1) * limb)]

    # JOBS
    # Every context runs two or three jobs, so the stream outlasts the upset budget.
    kinds = [stream.ext_job, stream.cmux_job, stream.raw_job, rotate_job, rescale_job,
             stream.ext_job] * ((contexts + 5) // 6)
    kinds = [kinds[k] for k in rng.permutation(contexts)]
    runs = []
    rings = [bench.context(c) for c in range(contexts)]
    for c, ctx in enumerate(rings):
        for number in range(2 + int(rng.integers(0, 2))):
            job, regions = kinds[c](ctx, 0xC00 + 16 * c + number)
            runs.append((ctx, job, regions))

    # DOORBELLS IN RANDOM ORDER
    bench.line("campaign_start")
    for c in rng.permutation(contexts):
        rings[c].doorbell()
        bench.wait(int(rng.integers(0, 200)))

    # RECORDS AND RESULTS
    for ctx, job, _ in runs:
        words, mask = job.record
        words = list(words)
        words[0] |= ctx.phase << 31
        bench.line(f"campaign_record {ctx.index} {ctx.record_address():x} {ctx.phase} 600000 "
                   f"{b.words_to_hex(words)} {b.words_to_hex(mask)} {UPSET_CODES:x}")
        ctx.cpl_slot += 1
        if ctx.cpl_slot == 1 << ctx.cpl_log:
            ctx.cpl_slot = 0
            ctx.phase ^= 1
    for ctx, job, regions in runs:
        bench.compare(regions)
        name = bench.lines.pop().split()[1]
        bench.line(f"campaign_compare {ctx.index} {name}")
    bench.line("campaign_end")
    bench.line("idle data 16 4000")
    bench.save()
    print(f"{len(runs)} jobs on {contexts} contexts, {upsets} upsets, "
          f"peaks {[job.peak for _, job, _ in runs]}")
