import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from cases import ext_product_case  # noqa: E402

ext_product_case(sys.argv[1], 16, 2048, 2048, 10, 2, False, 0x2048)
