import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from kill_cases import held_loads_live_case  # noqa: E402

held_loads_live_case(sys.argv[1], held_cycles=6000, settle=1200, seed=82)
