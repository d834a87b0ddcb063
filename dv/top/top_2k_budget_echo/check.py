#!/usr/bin/env python3
# =============================================================================
# check.py : unit-boundary error figures of the top_2k_budget_echo run
# =============================================================================

import os
import sys

sys.dont_write_bytecode = True

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import budget_check  # noqa: E402

if __name__ == "__main__":
    sys.exit(budget_check.main("top_2k_budget_echo", sys.argv[1]))
