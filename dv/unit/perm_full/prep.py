#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "perm"))
import prep as cases  # noqa: E402

if __name__ == "__main__":
    os.makedirs(sys.argv[1], exist_ok=True)
    cases.build_wide(sys.argv[1])
