import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from dispatch_cases import dispatch_mix_case  # noqa: E402

dispatch_mix_case(sys.argv[1], lanes=256, seed=39)
