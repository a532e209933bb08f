import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from bus_cases import count_slverr_case  # noqa: E402

count_slverr_case(sys.argv[1], "data", seed=61)
