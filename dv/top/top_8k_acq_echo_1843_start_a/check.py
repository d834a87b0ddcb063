#!/usr/bin/env python3
# =============================================================================
# check.py : reference receiver on the top_8k_acq_echo_1843_start_a capture
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import capture_check  # noqa: E402

if __name__ == "__main__":
    sys.exit(capture_check.main("top_8k_acq_echo_1843_start_a", 24, None))
