#!/usr/bin/env python3
# =============================================================================
# check.py : equalized cells after lock on the top_2k_image_lock_mer_b capture
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import lock_mer_check  # noqa: E402

if __name__ == "__main__":
    sys.exit(lock_mer_check.main("top_2k_image_lock_mer_b", 28, 24, 45.0))
