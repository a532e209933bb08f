import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from bus_cases import burst_cross_case  # noqa: E402

burst_cross_case(sys.argv[1], offsets=(1, 5, 8, 12, 15), seed=41)
