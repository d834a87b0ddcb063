#!/usr/bin/env python3
# =============================================================================
# check.py : post-Viterbi BER crossing against the reference model
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import sensitivity_check  # noqa: E402

POINTS_DB = [17.8, 17.4, 17.0, 16.6, 16.2]

if __name__ == "__main__":
    sys.exit(sensitivity_check.main("top_2k_sensitivity", POINTS_DB))
