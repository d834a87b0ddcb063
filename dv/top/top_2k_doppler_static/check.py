#!/usr/bin/env python3
# =============================================================================
# check.py : block against the model's fading decode on the top_2k_doppler_static capture
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import fading_check  # noqa: E402

if __name__ == "__main__":
    sys.exit(fading_check.main("top_2k_doppler_static", 0.0))
