import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from bfv_switch_cases import bfv_switch_offset_case  # noqa: E402

# V = 2 and f = 1, immediate 1 = 0x00020001
bfv_switch_offset_case(sys.argv[1], 16, 256, 1024, first=1, pairs=2, job_number=0x14F1)
