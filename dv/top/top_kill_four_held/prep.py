import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from kill_cases import four_held_case  # noqa: E402

four_held_case(sys.argv[1], held_cycles=16000, settle=2500, chain=200, window=5000, seed=64)
