#!/usr/bin/env python3
# =============================================================================
# check.py : 8K mode detection figures
# =============================================================================
import os
import runpy
import sys

sys.argv[0] = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "acq_timing", "check.py")
runpy.run_path(sys.argv[0], run_name="__main__")
