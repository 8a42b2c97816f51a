#!/usr/bin/env python3

import glob
import os
import sys


def read_windows(path):
    windows = {}
    with open(path) as f:
        for line in f:
            source, index, data = line.split()
            if len(data) != 256:
                raise ValueError(f"{path}: window {source}/{index} is not 128 bytes")
            windows[(int(source), int(index))] = data.lower()
    return windows


def main():
    folder = sys.argv[1] if len(sys.argv) > 1 else "."
    logged = {}
    for path in sorted(glob.glob(os.path.join(folder, "noise_src*.log"))):
        logged.update(read_windows(path))
    delivered = read_windows(os.path.join(folder, "delivered.log"))
    if not logged or not delivered:
        print(f"window check failed: {len(logged)} logged, {len(delivered)} delivered")
        return 1
    bad = 0
    for key, data in sorted(delivered.items()):
        if logged.get(key) != data:
            print(f"source {key[0]} window {key[1]}: delivered bytes differ from the noise log")
            bad += 1
    per_source = {}
    for source, _ in delivered:
        per_source[source] = per_source.get(source, 0) + 1
    print(f"window check: {len(delivered)} delivered windows against {len(logged)} logged, "
          f"{bad} mismatches, per source {dict(sorted(per_source.items()))}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
