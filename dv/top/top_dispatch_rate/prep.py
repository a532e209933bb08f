import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from dispatch_cases import FREE_SEQ, NOP_SEQ, dispatch_rate_case  # noqa: E402

variants = [("nop_1", NOP_SEQ, 1), ("nop_2", NOP_SEQ, 2), ("nop_8", NOP_SEQ, 8),
            ("nop_12", NOP_SEQ, 12), ("free_8", FREE_SEQ, 8)]
dispatch_rate_case(sys.argv[1], variants, seed=38)
