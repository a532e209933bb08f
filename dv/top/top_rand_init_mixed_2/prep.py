import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from cases import mixed_case  # noqa: E402

mixed_case(sys.argv[1], contexts=16, seed=61)
