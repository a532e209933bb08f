import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from campaign_cases import campaign_case  # noqa: E402

campaign_case(sys.argv[1], seed=83, upsets=500)
