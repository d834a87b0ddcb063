#!/usr/bin/env python3
# =============================================================================
# gen.py : class stimulus, cells through notched channels with AWGN
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "eqm_mer"))
import gen as base  # noqa: E402

WINDOW_LOG2 = 2

# A 0 dB echo at 0.9 Ng of 2K guard 1/4 puts a notch every 4.4 carriers and
# fills every class, and a 6 dB echo at 0.3 Ng leaves the lowest ones empty.
base.PATHS.update({
    "notch": [(0.7, 0.0), (0.7 * np.exp(0.4j), 461.0)],
    "six": [(0.8, 0.0), (0.4 * np.exp(1.1j), 154.0)],
})
base.AVG_LOG2 = WINDOW_LOG2


def class_plan():
    """One warm-up symbol, then windows of four symbols per condition."""
    plan = [dict(mode="2k", const="64qam", cn=30.0, valid=0, channel="notch")]
    conditions = [("64qam", 20.0, "notch"), ("64qam", 25.0, "notch"), ("64qam", 30.0, "notch"),
                  ("64qam", 40.0, "notch"), ("16qam", 16.0, "notch"), ("qpsk", 8.0, "notch"),
                  ("64qam", 20.0, "six"), ("64qam", 25.0, "six"), ("64qam", 20.0, "flat")]
    for const, cn, channel in conditions:
        plan += [dict(mode="2k", const=const, cn=cn, valid=1, channel=channel)
                 for _ in range(2 ** WINDOW_LOG2)]
    return plan


if __name__ == "__main__":
    base.main(class_plan)
