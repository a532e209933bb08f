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


# CONTAINMENT
# Context 0 is the victim and context 1 the survivor, each with its own prime and tables so that no
# twiddle slot is shared. Both jobs are rung together and the survivor runs well past the fault.
VICTIM, SURVIVOR = 0, 1
CAUSE_CODE = dict(residue="RESIDUE", uncorr="UNCORR", uncorr_stored="UNCORR", data_read="DATA_BUS", data_write="DATA_BUS",
                  key_read="KEY_BUS", watchdog="WATCHDOG", abort="ABORT", abort_key="ABORT")


def containment_case(outdir, cause, seed):
    lanes, pages, degree, logn = 16, 256, 1024, 10
    limb = 4 * degree
    bench = b.Bench(outdir, lanes, pages, seed=seed)
    bench.start()
    bench.line("latency data 8 160")
    bench.line("pressure data 70 60 70 60 60")
    bench.line("latency key 8 240")
    bench.line("pressure key 0 0 60 50 0")

    primes = m.ntt_primes(31, degree, count=2)
    victim_params, survivor_params = (
        cmd.ParamSet(logn, [bench.prime(q, m.primitive_root_2n(q, degree), degree)]) for q in primes)
    victim_in = bench.put_limbs(bench.random_limbs(2, degree, primes[0]))
    key_limbs = 6 if cause == "abort_key" else 2
    victim_key = bench.put_limbs(bench.random_limbs(key_limbs, degree, primes[0]), key=True)
    survivor_in = bench.put_limbs(bench.random_limbs(1, degree, primes[1]))
    victim_out = bench.buffer(8 * limb, output=True)
    follow_out = bench.buffer(2 * limb, output=True)
    survivor_out = bench.buffer(4 * limb, output=True)
    victim = bench.context(VICTIM, quota=192, wdog=800 if cause == "watchdog" else 0)
    survivor = bench.context(SURVIVOR)
    code = cmd.FAULT[CAUSE_CODE[cause]]

    # VICTIM JOB AND ITS QUEUED FOLLOW-UP
    victim.begin(0x100, victim_params)
    victim.add(cmd.load(0, victim_in, logn, cnt=1, stride=limb))
    victim.add(cmd.uop("KEY_LOAD", dst=4, logn=logn, cnt=key_limbs - 1, addr=victim_key, stride=limb))
    victim.add(cmd.uop("MUL", dst=2, src0=0, src1=1, logn=logn))
    if cause == "residue":
        victim.add(cmd.uop("NTT_FWD", dst=2, src0=2, logn=logn))
    victim.add(cmd.uop("NTT_FWD", dst=3, src0=2, logn=logn))
    for _ in range(7 if cause == "watchdog" else 0):
        victim.add(cmd.uop("NTT_FWD", dst=3, src0=3, logn=logn))
    victim.add(cmd.uop("ADD", dst=6, src0=4, src1=5, logn=logn))
    victim.add(cmd.store(0, victim_out, logn, cnt=6, stride=limb))
    victim_job = victim.end(expect_code=code)
    victim.begin(0x101, victim_params)
    victim.add(cmd.load(0, victim_in, logn))
    victim.add(cmd.store(0, follow_out, logn))
    victim.end()

    # SURVIVOR JOB
    # Three round trips through the transform pair, so the job runs long after the fault.
    survivor.begin(0x200, survivor_params)
    survivor.add(cmd.load(0, survivor_in, logn))
    for _ in range(3):
        survivor.add(cmd.uop("NTT_FWD", dst=1, src0=0, logn=logn))
        survivor.add(cmd.uop("NTT_INV", dst=0, src0=1, logn=logn))
    survivor.add(cmd.store(0, survivor_out, logn, cnt=1, stride=limb))
    survivor_job = survivor.end()

    # FAULT SOURCE
    if cause == "residue":
        bench.line(f"residue ntt {VICTIM} {cmd.OP['NTT_FWD']:x} 2 2")
    elif cause == "uncorr":
        bench.line(f"poison read {VICTIM} {cmd.OP['MUL']:x} 2")
    elif cause == "uncorr_stored":
        bench.line(f"poison load {VICTIM} {cmd.OP['LOAD']:x} 0")
    elif cause == "data_read":
        bench.line(f"error data 0 {victim_in + limb:x} {victim_in + 2 * limb - 1:x} 2 2")
    elif cause == "data_write":
        bench.line(f"error data 0 {victim_out + 5 * limb:x} {victim_out + 6 * limb - 1:x} 2 1")
    elif cause == "abort_key":
        # Slow key reads keep most of the key load on the bus when the abort arrives.
        bench.line("latency key 400 800")
    elif cause == "key_read":
        bench.line(f"error key 0 {victim_key + limb:x} {victim_key + 2 * limb - 1:x} 2")

    # Every burst of the victim must have finished before its record, and none may follow it.
    record = victim.record_address()
    bench.line(f"drain {record:x} {record + b.BEAT_BYTES:x}")
    bench.line(f"drain_range {victim_in:x} {victim_in + 2 * limb:x}")
    bench.line(f"drain_range {victim_out:x} {follow_out + 2 * limb:x}")
    bench.line(f"drain_range {victim_key:x} {victim_key + key_limbs * limb:x}")
    bench.line(f"guard {follow_out:x} {follow_out + 2 * limb:x}")
    if cause == "uncorr_stored":
        # The survivor's load must be over before the victim's starts, because the poison is
        # placed on the first row that the data DMA writes after the victim's LOAD issues.
        survivor.doorbell()
        bench.poll(survivor.reg("CTX_STATUS"), 0x7, b.STATE["RUN"])
        bench.line("idle data 50 20000")
        victim.doorbell()
    else:
        victim.doorbell()
        survivor.doorbell()
    if cause == "abort":
        bench.line("wait_keys 4 20000")
        bench.line("drain_open 0")
        bench.write(victim.reg("ABORT"), 1)
    elif cause == "abort_key":
        bench.line("wait_keys 8 20000")
        bench.line("drain_open 1")
        bench.write(victim.reg("ABORT"), 1)
    victim.wait_record(victim.fault_record(code, victim_job), timeout=100000)
    bench.line("drain_check")
    if cause == "residue":
        bench.line("residue_check 2 1")
        bench.read(b.FAULT_COUNT + 4 * 9, 2)
    elif cause in ("uncorr", "uncorr_stored"):
        bench.line("poison_check")

    # FAULTED STATE
    # The follow-up job's descriptors must have been dropped from the chip as well.
    bench.read(victim.reg("CTX_STATUS"), b.STATE["FAULTED"] | code << 8, 0x1FFF07)
    bench.read(b.IRQ_STATUS, 1 << (16 + VICTIM), 1 << (16 + VICTIM))
    bench.read(b.ERRLOG_ENTRY, 1 << 31 | code << 16 | VICTIM << 8, 0x80FF0F00)

    # SURVIVOR RESULT
    survivor.wait_record(survivor_job.record, timeout=100000)
    bench.compare([(survivor_out, 2 * limb)])
    bench.line("noerror data")
    bench.line("noerror key")

    # CLEAR, FOLLOW-UP DROPPED
    victim.clear_fault()
    bench.read(victim.reg("CTX_STATUS"), b.STATE["IDLE"], 0xFF07)
    bench.read(victim.reg("RING_HEAD"), victim.tail)
    bench.line("guard_check 0")

    # EVERY PAGE BACK
    # The survivor's next job declares the whole scratchpad, so it is admitted only once the
    # victim's pages and reservation have returned.
    survivor.begin(0x201, survivor_params, peak=pages)
    survivor.add(cmd.load(0, survivor_in, logn))
    survivor.add(cmd.store(0, survivor_out + 2 * limb, logn))
    job = survivor.end()
    survivor.doorbell()
    survivor.wait_record(job.record, timeout=20000)
    bench.compare([(survivor_out + 2 * limb, limb)])

    # VICTIM WORKS AGAIN
    victim.begin(0x102, victim_params)
    victim.add(cmd.load(0, victim_in, logn))
    victim.add(cmd.store(0, follow_out, logn))
    job = victim.end()
    victim.doorbell()
    victim.wait_record(job.record, timeout=20000)
    bench.compare([(follow_out, limb)])
    bench.save()
    print(f"{cause}: victim peak {victim_job.peak}, survivor peak {survivor_job.peak} pages, "
          f"fault code {code:#04x}")
