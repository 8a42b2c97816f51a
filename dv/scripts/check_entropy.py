#!/usr/bin/env python3
import argparse
import hashlib
import re
import sys
from collections import defaultdict
from pathlib import Path

BLOCK_BYTES = 32
WINDOW_SAMPLES = 1024


def rct_cutoff():
    include = Path(__file__).resolve().parents[2] / "rtl" / "include" / "cm_health.vh"
    match = re.search(r"CM_HEALTH_RCT_CUTOFF\s*=\s*(\d+)", include.read_text())
    if not match:
        sys.exit(f"no repetition-count cutoff in {include}")
    return int(match.group(1))


def read_windows(path):
    """Return {(epoch, source): [(index, faults, bits)]} with bits as a '0'/'1' string."""
    streams = defaultdict(list)
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields or fields[0] != "W":
            continue
        epoch, source, index, faults = (int(x) for x in fields[1:5])
        bits = bin(int(fields[6], 16))[2:].zfill(WINDOW_SAMPLES)
        streams[(epoch, source)].append((index, faults, bits))
    return streams


def failing_samples(bits, cutoff):
    """Sample positions where a repetition run reaches the cutoff."""
    fails = []
    run = 0
    previous = None
    for position, bit in enumerate(bits):
        run = run + 1 if bit == previous else 1
        previous = bit
        if run >= cutoff:
            fails.append(position)
    return fails


class WindowIndex:
    def __init__(self, streams, cutoff):
        self.digests = {}  # digest -> (epoch, source, start sample, tainted, aligned)
        self.streams = {}
        self.fails = {}
        self.shifted_done = set()
        self.logged = 0
        self.injected = 0
        for key, windows in streams.items():
            windows.sort()
            bits = "".join(w[2] for w in windows)
            if any(w[0] != i for i, w in enumerate(windows)):
                sys.exit(f"windows of epoch {key[0]} source {key[1]} are not consecutive")
            self.streams[key] = bits
            self.fails[key] = failing_samples(bits, cutoff)
            for index, faults, _ in windows:
                self.logged += 1
                self.injected += faults > 0
                self.add(key, index * WINDOW_SAMPLES, True)

    def tainted(self, key, start):
        return any(start <= p < start + WINDOW_SAMPLES for p in self.fails[key])

    def add(self, key, start, aligned):
        bits = self.streams[key][start:start + WINDOW_SAMPLES]
        digest = hashlib.sha256(int(bits, 2).to_bytes(WINDOW_SAMPLES // 8, "big")).digest()
        if digest not in self.digests:
            self.digests[digest] = (key[0], key[1], start, self.tainted(key, start), aligned)

    def add_every_offset(self, epoch):
        """Windows at every sample offset, for sources that requalified mid-stream."""
        for key in self.streams:
            if key[0] != epoch or key in self.shifted_done:
                continue
            self.shifted_done.add(key)
            for start in range(len(self.streams[key]) - WINDOW_SAMPLES + 1):
                self.add(key, start, False)


def read_deliveries(path):
    """Return {(epoch, func): bytes} in completion order and the completion count."""
    streams = defaultdict(bytearray)
    completions = 0
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields or fields[0] != "E":
            continue
        completions += 1
        epoch, func = int(fields[1]), int(fields[2])
        data = streams[(epoch, func)]
        if fields[7] != "-":
            data += bytes.fromhex(fields[7])
    return streams, completions


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--windows", default="windows.log")
    parser.add_argument("--entropy", default="entropy.log")
    parser.add_argument("--min-blocks", type=int, default=0)
    parser.add_argument("--whole", action="store_true", help="every stream is whole blocks")
    parser.add_argument("--expect-none", action="store_true", help="no entropy may be delivered")
    parser.add_argument("--epochs", type=int, default=0, help="blocks needed in this many epochs")
    args = parser.parse_args()

    index = WindowIndex(read_windows(args.windows), rct_cutoff())
    deliveries, completions = read_deliveries(args.entropy)
    problems = []
    used = {}
    blocks = 0
    unaligned = 0
    per_epoch = defaultdict(int)
    per_func = defaultdict(int)

    for (epoch, func), data in sorted(deliveries.items()):
        whole = len(data) - len(data) % BLOCK_BYTES
        for offset in range(0, whole, BLOCK_BYTES):
            block = bytes(data[offset:offset + BLOCK_BYTES])
            where = f"epoch {epoch} function {func} block {offset // BLOCK_BYTES}"
            if block not in index.digests:
                index.add_every_offset(epoch)
            if block not in index.digests:
                problems.append(f"{where}: {block.hex()} matches no logged window")
                continue
            window = index.digests[block]
            if block in used:
                problems.append(f"{where}: digest already delivered as {used[block]}")
                continue
            used[block] = where
            if window[3]:
                problems.append(f"{where}: window at sample {window[2]} of source {window[1]} "
                                "holds a failing sample")
            blocks += 1
            unaligned += not window[4]
            per_epoch[epoch] += 1
            per_func[func] += 1
        tail = bytes(data[whole:])
        if tail:
            if args.whole:
                problems.append(f"epoch {epoch} function {func}: {len(tail)} bytes past the last block")
            elif not any(d.startswith(tail) and d not in used for d in index.digests):
                problems.append(f"epoch {epoch} function {func}: trailing {len(tail)} bytes "
                                "start no logged digest")

    print(f"check_entropy: {index.logged} windows logged ({index.injected} with injected faults), "
          f"{completions} window completions, {blocks} blocks matched ({unaligned} off the "
          f"aligned grid)")
    if per_func:
        counts = " ".join(f"{func}:{per_func[func]}" for func in sorted(per_func))
        print(f"check_entropy: blocks per function {counts}")
    if args.expect_none and any(len(d) for d in deliveries.values()):
        problems.append("entropy delivered where none may be")
    if blocks < args.min_blocks:
        problems.append(f"{blocks} blocks delivered, at least {args.min_blocks} needed")
    if args.epochs and len([e for e in per_epoch if per_epoch[e] > 0]) < args.epochs:
        problems.append(f"blocks delivered in {len(per_epoch)} epochs, {args.epochs} needed")
    for problem in problems[:40]:
        print(f"check_entropy: FAIL {problem}")
    if problems:
        print(f"check_entropy: {len(problems)} problems")
        return 1
    print("check_entropy: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
