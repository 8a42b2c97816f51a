#!/usr/bin/env python3
import argparse
import hashlib
import random
from pathlib import Path


def port_word(digest):
    # Word i of the pool port holds digest bytes 4i..4i+3, byte 4i in bits 7:0
    value = 0
    for index, byte in enumerate(digest):
        value |= byte << (8 * index)
    return value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--count", type=int, default=240)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    out = Path(args.outdir)
    windows = []
    digests = []
    for _ in range(args.count):
        window = bytes(rng.getrandbits(8) for _ in range(128))
        windows.append(window.hex())
        digests.append(f"{port_word(hashlib.sha256(window).digest()):064x}")

    (out / "windows.hex").write_text("\n".join(windows) + "\n")
    (out / "digests.hex").write_text("\n".join(digests) + "\n")
    (out / "count.txt").write_text(f"{args.count}\n")


if __name__ == "__main__":
    main()
