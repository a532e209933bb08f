import os
import runpy

here = os.path.dirname(os.path.abspath(__file__))
runpy.run_path(os.path.join(here, "..", "top_regs", "prep.py"), run_name="__main__")
