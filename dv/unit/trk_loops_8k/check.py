#!/usr/bin/env python3
# =============================================================================
# check.py : 8K loop words and lock bits against the closed-loop model
# =============================================================================
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "trk_loops"))
import check  # noqa: E402

if __name__ == "__main__":
    check.main()
