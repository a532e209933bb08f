import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from tfhe_cases import blind_rotate_case  # noqa: E402

blind_rotate_case(sys.argv[1], 16, 2048, 2048, 10, 2, 2046, 2, 0x1802)
