import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from tfhe_cases import sample_extract_corner_case  # noqa: E402

sample_extract_corner_case(sys.argv[1], 16, 2048, 1024, 0x1A03)
