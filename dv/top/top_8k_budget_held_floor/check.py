#!/usr/bin/env python3
# =============================================================================
# check.py : top_8k_budget_held_floor figures with the earlier estimate line
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import budget_check  # noqa: E402

if __name__ == "__main__":
    sys.exit(budget_check.main("top_8k_budget_held_floor", sys.argv[1], estimate_floor=True))
