import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from cases import release_busy_case  # noqa: E402

release_busy_case(sys.argv[1], jobs=3, chain=8, settle=8000, window=5000, seed=71)
