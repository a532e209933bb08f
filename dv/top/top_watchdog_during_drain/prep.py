import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))
sys.path.insert(0, os.path.join(here, "..", "common"))

from kill_cases import watchdog_drain_case  # noqa: E402

watchdog_drain_case(sys.argv[1], budget=3000, held_cycles=15000, rounds=8, seed=65)
