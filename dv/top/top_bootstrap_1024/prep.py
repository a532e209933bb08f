import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from tfhe_cases import bootstrap_case  # noqa: E402

bootstrap_case(sys.argv[1], 16, 2048, 1024, 16, 7, 2, 16, [3, 0, 2, 1], 2, 0xB001)
