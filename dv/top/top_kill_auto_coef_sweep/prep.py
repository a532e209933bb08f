import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from kill_cases import auto_coef_sweep_case  # noqa: E402

auto_coef_sweep_case(sys.argv[1], offsets=range(300, 1021, 60), ring_delay=250, seed=61)
