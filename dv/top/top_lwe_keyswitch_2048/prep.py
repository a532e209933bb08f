import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from tfhe_cases import lwe_keyswitch_case  # noqa: E402

lwe_keyswitch_case(sys.argv[1], 16, 2048, 2048, 512, 10, 2, [(0, 3), (2046, 2)], 0x1902)
