import numpy as np

import lmfmodel as m
from lmfmodel import bench as b
from lmfmodel import command as cmd
from lmfmodel import tfhe


def ext_product_case(outdir, lanes, pages, degree, base_log, levels, in_place, job_number, peak=None):
    """One context, one job: LOAD (a, b), EXT_PRODUCT with the key in the key store, STORE."""
    bench = b.Bench(outdir, lanes, pages, seed=degree)
    rng = bench.rng
    q = m.ntt_primes(31, degree, count=2)[1]
    psi = m.primitive_root_2n(q, degree)
    logn = degree.bit_length() - 1
    limb_bytes = 4 * degree

    # CIPHERTEXT AND KEY
    secret = rng.integers(0, 2, size=degree, dtype=np.uint64)
    message = rng.integers(0, 8, size=degree, dtype=np.uint64) * np.uint64(q // 8)
    a, b_poly = tfhe.rlwe_encrypt(message, secret, q, rng)
    mu = np.zeros(degree, dtype=np.uint64)
    mu[int(rng.integers(0, degree))] = 1
    key = tfhe.rgsw_key_limbs(mu, secret, q, psi, base_log, levels, rng)

    bench.start(microcode=True)
    bench.line("latency data 8 160")
    bench.line("pressure data 70 60 70 60 60")
    bench.line("latency key 8 240")
    bench.line("pressure key 0 0 60 50 0")

    prime = bench.prime(q, psi, degree)
    params = cmd.ParamSet(logn, [prime], base_log, levels)
    input_addr = bench.put_limbs([a, b_poly])
    key_addr = bench.put_limbs(key, key=True)
    output_addr = bench.buffer(2 * limb_bytes, output=True)

    # ONE JOB
    ctx = bench.context(0)
    h_in, h_out, h_scratch = 4, 4 if in_place else 6, 32
    ctx.begin(job_number, params, peak=peak)
    ctx.add(cmd.load(h_in, input_addr, logn, cnt=1, stride=limb_bytes))
    ctx.add(cmd.ext_product(h_in, h_out, h_scratch, key_addr, limb_bytes, pidx=0))
    ctx.add(cmd.store(h_out, output_addr, logn, cnt=1, stride=limb_bytes))
    job = ctx.end()
    ctx.doorbell()
    ctx.wait_record(job.record)
    bench.compare([(output_addr, 2 * limb_bytes)])

    # The model's result must decrypt to mu times the message before the block is held to it.
    result = bench.data.read_words(output_addr, 2 * degree).reshape(2, degree)
    error = tfhe.centered(m.mod_sub(tfhe.rlwe_phase(result[0], result[1], secret, q),
                                    m.negacyclic_mul_schoolbook(mu, message, q), q), q)
    if np.abs(error).max() >= q // 16:
        raise ValueError(f"model external product does not decrypt, error {np.abs(error).max()}")
    print(f"peak {job.peak} pages, decryption error {np.abs(error).max()} of {q // 16}")

    # STATUS AFTER THE JOB
    bench.read(ctx.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF0F)
    bench.read(ctx.reg("JOB_NUMBER"), job_number)
    bench.read(ctx.reg("RING_HEAD"), ctx.tail)
    bench.read(ctx.reg("CPL_INDEX"), 0x10001)
    bench.read(b.IRQ_STATUS, 1)
    bench.line("irq 0")
    bench.write(b.IRQ_MASK, 1)
    bench.line("irq 1")
    bench.write(b.IRQ_STATUS, 1)
    bench.read(b.IRQ_STATUS, 0)
    bench.line("irq 0")
    bench.read(b.ERRLOG_STATUS, 0)
    bench.line("idle data 16 2000")
    bench.read(b.STATUS, b.STATUS_INIT_DONE | b.STATUS_IDLE)
    bench.save()
