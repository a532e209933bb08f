import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from kill2_cases import nine_busy_case  # noqa: E402

nine_busy_case(sys.argv[1], pages=2048, groups=60, settle=14000, window=5000, seed=73)
