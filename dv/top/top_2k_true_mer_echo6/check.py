#!/usr/bin/env python3
# =============================================================================
# check.py : MER readouts against the true MER of the capture
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import true_mer_check  # noqa: E402

if __name__ == "__main__":
    sys.exit(true_mer_check.main("top_2k_true_mer_echo6", 100))
