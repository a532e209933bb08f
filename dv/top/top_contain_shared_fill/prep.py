import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from cases import shared_fill_case  # noqa: E402

shared_fill_case(sys.argv[1], seed=53)
