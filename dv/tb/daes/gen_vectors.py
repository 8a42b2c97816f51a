#!/usr/bin/env python3
import argparse
import random
from pathlib import Path

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    parser.add_argument("--count", type=int, default=3000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    out = Path(args.outdir)
    keys = []
    blocks = []
    ciphers = []
    for _ in range(args.count):
        key = rng.randbytes(32)
        block = rng.randbytes(16)
        encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
        keys.append(key.hex())
        blocks.append(block.hex())
        ciphers.append((encryptor.update(block) + encryptor.finalize()).hex())

    (out / "keys.hex").write_text("\n".join(keys) + "\n")
    (out / "blocks.hex").write_text("\n".join(blocks) + "\n")
    (out / "ciphers.hex").write_text("\n".join(ciphers) + "\n")
    (out / "count.txt").write_text(f"{args.count}\n")


if __name__ == "__main__":
    main()
