#!/usr/bin/env python3
import argparse
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
from check_entropy import (WINDOW_SAMPLES, WindowIndex, read_deliveries, read_windows,  # noqa: E402
                           rct_cutoff)

APT_CUTOFF = 810
WORD_BYTES = 4


def apt_fails(bits):
    return bits.count(bits[0]) >= APT_CUTOFF


def read_expectations(path):
    drops = defaultdict(list)
    cuts = defaultdict(list)
    lines = []
    if not Path(path).exists():
        return drops, cuts, lines
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "DROP":
            epoch, func, index = (int(x) for x in fields[1:4])
            drops[(epoch, func)].append(index)
        elif fields[0] == "CUT":
            epoch, func, cycle = (int(x) for x in fields[1:4])
            cuts[(epoch, func)].append(cycle)
        else:
            lines.append(fields)
    return drops, cuts, lines


def read_completions(path):
    """Return {(epoch, func): [(first_cycle, [words])]} in completion order."""
    streams = defaultdict(list)
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields or fields[0] != "E" or fields[7] == "-":
            continue
        data = bytes.fromhex(fields[7])
        words = [data[i:i + WORD_BYTES] for i in range(0, len(data), WORD_BYTES)]
        streams[(int(fields[1]), int(fields[2]))].append((int(fields[4]), words))
    return streams


class Matcher:
    """Follows one function's words through consecutive digests.

    A new digest starts after the eighth word of the last one, or at the first
    word of a completion that left after a pool reset (zeroize or FLR), which
    discards the rest of the digest then in the pool.
    """

    def __init__(self, index, epoch):
        self.index = index
        self.epoch = epoch
        self.by_first = None

    def first_words(self):
        if self.by_first is None:
            self.by_first = defaultdict(list)
            for digest, window in self.index.digests.items():
                if window[0] == self.epoch:
                    self.by_first[digest[:WORD_BYTES]].append(digest)
        return self.by_first

    def start(self, word, used):
        for attempt in range(2):
            found = [d for d in self.first_words().get(word, []) if d not in used]
            if found:
                return found[0]
            if attempt == 0:
                self.index.add_every_offset(self.epoch)
                self.by_first = None
        return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--windows", default="windows.log")
    parser.add_argument("--entropy", default="entropy.log")
    parser.add_argument("--expect", default="named_expect.txt")
    parser.add_argument("--min-blocks", type=int, default=0)
    parser.add_argument("--apt", action="store_true", help="also reject windows failing the APT")
    args = parser.parse_args()

    streams = read_windows(args.windows)
    index = WindowIndex(streams, rct_cutoff())
    _, completions = read_deliveries(args.entropy)
    drops, cuts, lines = read_expectations(args.expect)
    problems = []
    used = {}
    blocks = 0
    partial = 0
    delivered = defaultdict(list)  # (epoch, source) -> start samples of whole digests
    touched = defaultdict(list)  # the same for digests with any word delivered

    # Checked on the first word, so that part of a failing window is caught too
    def begin(where, digest):
        window = index.digests[digest]
        key = (window[0], window[1])
        bits = index.streams[key][window[2]:window[2] + WINDOW_SAMPLES]
        used[digest] = where
        touched[key].append(window[2])
        if window[3]:
            problems.append(f"{where}: window at sample {window[2]} of source {window[1]} fails "
                            "the repetition-count test")
        if args.apt and apt_fails(bits):
            problems.append(f"{where}: window at sample {window[2]} of source {window[1]} fails "
                            "the adaptive-proportion test")

    def accept(where, digest, window):
        nonlocal blocks
        delivered[(window[0], window[1])].append(window[2])
        blocks += 1

    for (epoch, func), completions_of in sorted(read_completions(args.entropy).items()):
        gaps = set(drops.get((epoch, func), []))
        resets = sorted(cuts.get((epoch, func), []))
        matcher = Matcher(index, epoch)
        digest = None
        position = 8
        word_index = 0
        restarts = 0
        for number, (first_cycle, words) in enumerate(completions_of):
            allowed = len([c for c in resets if c <= first_cycle]) - restarts
            where = f"epoch {epoch} function {func} completion {number}"
            for offset, word in enumerate(words):
                while word_index in gaps:
                    if digest is None or position >= 8:
                        problems.append(f"{where}: dropped word {word_index} starts a digest")
                    position += 1
                    word_index += 1
                    if position == 8:
                        accept(where, digest, index.digests[digest])
                word_index += 1
                if digest is not None and position < 8 and digest[4 * position:4 * position + 4] == word:
                    position += 1
                    if position == 8:
                        accept(where, digest, index.digests[digest])
                    continue
                if digest is not None and position < 8:
                    if offset == 0 and allowed > 0:
                        restarts += 1
                        allowed -= 1
                    else:
                        problems.append(f"{where}: word {offset} is {word.hex()}, not word "
                                        f"{position} of the digest being delivered")
                        break
                digest = matcher.start(word, used)
                if digest is None:
                    problems.append(f"{where}: word {offset} ({word.hex()}) starts no logged "
                                    "digest")
                    break
                begin(where, digest)
                position = 1
            else:
                continue
            break
        if digest is not None and 0 < position < 8:
            partial += 1

    for fields in lines:
        if fields[0] == "LASTFAIL":
            epoch, source, number = (int(x) for x in fields[1:4])
            bits = index.streams.get((epoch, source), "")
            start = number * WINDOW_SAMPLES
            end = start + WINDOW_SAMPLES
            cutoff = rct_cutoff()
            if len(bits) < end + 1:
                problems.append(f"LASTFAIL: window {number} of source {source} not logged")
                continue
            run = bits[end - cutoff:end]
            shaped = (run == run[0] * cutoff and bits[end - cutoff - 1] != run[0]
                      and bits[end] != run[0])
            if not shaped:
                problems.append(f"LASTFAIL: window {number} of source {source} does not end on a "
                                f"run of exactly {cutoff}")
            if any(start <= s < end for s in touched[(epoch, source)]):
                problems.append(f"LASTFAIL: window {number} of source {source} delivered")
            else:
                print(f"check_named: epoch {epoch} source {source} window {number} ends on a run "
                      f"of {cutoff}, not delivered")
        elif fields[0] == "AFTER":
            epoch, source, sample, count = (int(x) for x in fields[1:5])
            later = [s for s in delivered[(epoch, source)] if s >= sample]
            print(f"check_named: epoch {epoch} source {source}: {len(later)} blocks from windows "
                  f"after sample {sample}")
            if len(later) < count:
                problems.append(f"AFTER: {len(later)} blocks of source {source} after sample "
                                f"{sample}, at least {count} needed")
        elif fields[0] == "DELIVERED":
            epoch, source, number = (int(x) for x in fields[1:4])
            if number * WINDOW_SAMPLES not in delivered[(epoch, source)]:
                problems.append(f"DELIVERED: window {number} of source {source} in epoch {epoch} "
                                "never delivered")
            else:
                print(f"check_named: epoch {epoch} source {source} window {number} delivered")

    print(f"check_named: {index.logged} windows logged, {completions} window completions, "
          f"{blocks} whole blocks matched, {partial} streams end inside a block")
    if blocks < args.min_blocks:
        problems.append(f"{blocks} blocks delivered, at least {args.min_blocks} needed")
    for problem in problems[:40]:
        print(f"check_named: FAIL {problem}")
    if problems:
        print(f"check_named: {len(problems)} problems")
        return 1
    print("check_named: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
