import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from kill_cases import full_window_case  # noqa: E402

full_window_case(sys.argv[1], held_cycles=8000, seed=81)
