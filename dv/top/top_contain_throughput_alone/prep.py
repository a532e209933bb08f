import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from cases import release_case  # noqa: E402

release_case(sys.argv[1], others=2, runs=12, chain=40, seed=47, compare_runs=True, baseline="alone")
