import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from tfhe_cases import blind_rotate_case  # noqa: E402

blind_rotate_case(sys.argv[1], 16, 2048, 1024, 7, 3, 5, 3, 0x1801)
