import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from kill2_cases import twiddle_held_case  # noqa: E402

twiddle_held_case(sys.argv[1], held_cycles=16000, seed=72)
