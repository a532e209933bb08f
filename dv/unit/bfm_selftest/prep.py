import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import lmfmodel as m  # noqa: E402

MEM_BASE = 0x4000_0000
MEM_BYTES = 1 << 20
IMAGE_ADDR = MEM_BASE + 0x8000
N = 1024

outdir = sys.argv[1]
os.makedirs(outdir, exist_ok=True)

q = m.ntt_primes(31, N)[0]
psi = m.primitive_root_2n(q, N)
rng = np.random.default_rng(7)
limb = m.ntt(rng.integers(0, q, size=N, dtype=np.uint64), q, psi)

image = m.HostImage(MEM_BASE, MEM_BYTES)
image.write_words(IMAGE_ADDR, limb)
image.save_hex(os.path.join(outdir, "image.hex"))
with open(os.path.join(outdir, "words.hex"), "w") as handle:
    handle.write("\n".join(f"{int(word):08x}" for word in limb) + "\n")
