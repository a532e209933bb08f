import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from kill_cases import queue_head_case  # noqa: E402

queue_head_case(sys.argv[1], holder_abort=True, seed=63)
