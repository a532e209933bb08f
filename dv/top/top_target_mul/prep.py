import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from cases import mul_rate_case  # noqa: E402

mul_rate_case(sys.argv[1], lanes=256, pages=2048, degree=65536, products=8, limit=284, seed=17)
