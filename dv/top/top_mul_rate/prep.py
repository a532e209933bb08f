import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from cases import mul_rate_case  # noqa: E402

# At 16 lanes a 4,096-word limb has the 256 rows of a 65,536-word limb at 256 lanes, so the rate is
# held to the full-size limit of 284 cycles per product. It is a proxy, not the target.
mul_rate_case(sys.argv[1], lanes=16, pages=2048, degree=4096, products=8, limit=284, seed=17)
