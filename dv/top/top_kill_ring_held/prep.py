import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from kill2_cases import ring_held_case  # noqa: E402

ring_held_case(sys.argv[1], held_cycles=16000, settle=1500, chain=100, seed=71)
