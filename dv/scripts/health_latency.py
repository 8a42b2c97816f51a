#!/usr/bin/env python3

import argparse
import math
import os
import sys

from scipy.stats import binom

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_health_cutoffs  # noqa: E402


def apt_detect_probability(p_one, window, cutoff):
    # The first sample of the window sets the value that is counted, and it
    # counts itself, so the window fails when 1 + Bin(W-1, p) reaches C.
    hit_one = binom.sf(cutoff - 2, window - 1, p_one)
    hit_zero = binom.sf(cutoff - 2, window - 1, 1.0 - p_one)
    return p_one * hit_one + (1.0 - p_one) * hit_zero


def bias_bound(p_one, window, cutoff, miss):
    # Samples from the first biased sample to the failing one, inclusive.
    # The fault may start just after a window opens, so the first full window
    # starts up to W-1 samples later, and a failing window fails by its end.
    q = apt_detect_probability(p_one, window, cutoff)
    if q <= 0.0:
        return q, None
    windows = 1 if q >= 1.0 else max(1, math.ceil(math.log(miss) / math.log1p(-q)))
    return q, (window - 1) + windows * window


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="health_bounds.txt")
    parser.add_argument("--bias", type=float, nargs="*", default=[0.9, 0.8],
                        help="probability of a one under each injected bias")
    parser.add_argument("--miss", type=float, default=1e-9,
                        help="allowed probability that a bias goes undetected within its bound")
    args = parser.parse_args()

    consts = gen_health_cutoffs.constants()
    rct = consts["CM_HEALTH_RCT_CUTOFF"]
    apt = consts["CM_HEALTH_APT_CUTOFF"]
    window = consts["CM_HEALTH_APT_WINDOW"]

    rows = [("rct_cutoff", rct), ("apt_cutoff", apt), ("apt_window", window)]
    # A stuck source or a burst of at least C equal samples fails on the C-th
    # equal sample at the latest
    rows.append(("stuck", rct))
    rows.append(("burst", rct))
    for p_one in args.bias:
        q, bound = bias_bound(p_one, window, apt, args.miss)
        if bound is None:
            print(f"bias {p_one}: never detected by the APT", file=sys.stderr)
            return 1
        print(f"bias {p_one}: APT detects a window with probability {q:.6g}")
        rows.append((f"bias{round(p_one * 1000)}", bound))

    with open(args.out, "w") as f:
        for name, value in rows:
            f.write(f"{name} {value}\n")
    for name, value in rows:
        print(f"{name:12s} {value}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
