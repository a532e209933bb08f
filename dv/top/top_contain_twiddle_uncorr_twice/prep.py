import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from cases import twiddle_uncorr_case  # noqa: E402

twiddle_uncorr_case(sys.argv[1], seed=79, reissue_fails=True)
