import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from kill_cases import mixed_causes_case  # noqa: E402

mixed_causes_case(sys.argv[1], held_cycles=14000, error_cycles=8000, budget=8200, abort_delay=100,
                  chain=240, settle=2500, window=5000, seed=83)
