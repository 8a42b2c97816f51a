#!/usr/bin/env python3
import argparse
import hashlib
import re
import sys
from collections import defaultdict
from pathlib import Path

# Health tests of the specification ("Entropy path")
WINDOW_SAMPLES = 1024
RCT_CUTOFF = 61
APT_CUTOFF = 810

DIGEST_WORDS = 8
WORD_BYTES = 4

# Seed port ("Seeds" in the pool manager section): a take of 16 words, of
# which the first 12 are the seed
SEED_TAKE_WORDS = 16
SEED_WORDS = 12


def check_health_include():
    """The generated include must hold the cutoffs the specification states."""
    include = Path(__file__).resolve().parents[2] / "rtl" / "include" / "cm_health.vh"
    text = include.read_text()
    problems = []
    for name, value in (("RCT_CUTOFF", RCT_CUTOFF), ("APT_CUTOFF", APT_CUTOFF),
                        ("APT_WINDOW", WINDOW_SAMPLES)):
        match = re.search(rf"CM_HEALTH_{name}\s*=\s*(\d+)", text)
        if not match or int(match.group(1)) != value:
            problems.append(f"{include.name}: CM_HEALTH_{name} is not {value}")
    return problems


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


def rct_failures(bits):
    """Sample positions where a repetition run reaches the cutoff."""
    fails = []
    run = 0
    previous = None
    for position, bit in enumerate(bits):
        run = run + 1 if bit == previous else 1
        previous = bit
        if run >= RCT_CUTOFF:
            fails.append(position)
    return fails


def apt_fails(bits):
    return bits.count(bits[0]) >= APT_CUTOFF


UNJUDGED = object()


class WindowIndex:
    """Digests of every logged window, with the health verdict on each."""

    def __init__(self, streams):
        self.digests = {}  # digest -> (epoch, source, start sample, faulty, aligned)
        self.streams = {}
        self.rct = {}
        self.shifted_done = set()
        self.logged = 0
        self.injected = 0
        for key, windows in streams.items():
            windows.sort()
            if any(w[0] != i for i, w in enumerate(windows)):
                sys.exit(f"windows of epoch {key[0]} source {key[1]} are not consecutive")
            self.streams[key] = "".join(w[2] for w in windows)
            self.rct[key] = rct_failures(self.streams[key])
            for index, faults, _ in windows:
                self.logged += 1
                self.injected += faults > 0
                self.add(key, index * WINDOW_SAMPLES, True)

    def faulty(self, key, start):
        bits = self.streams[key][start:start + WINDOW_SAMPLES]
        if any(start <= p < start + WINDOW_SAMPLES for p in self.rct[key]):
            return "repetition-count"
        if apt_fails(bits):
            return "adaptive-proportion"
        return None

    # Windows off the aligned grid are judged only once delivered, because
    # judging every sample offset up front costs minutes
    def add(self, key, start, aligned):
        bits = self.streams[key][start:start + WINDOW_SAMPLES]
        digest = hashlib.sha256(int(bits, 2).to_bytes(WINDOW_SAMPLES // 8, "big")).digest()
        if digest not in self.digests:
            verdict = self.faulty(key, start) if aligned else UNJUDGED
            self.digests[digest] = (key[0], key[1], start, verdict, aligned)

    def verdict(self, digest):
        epoch, source, start, verdict, aligned = self.digests[digest]
        if verdict is UNJUDGED:
            verdict = self.faulty((epoch, source), start)
            self.digests[digest] = (epoch, source, start, verdict, aligned)
        return verdict

    def add_every_offset(self, epoch):
        """Windows at every sample offset, for sources that requalified mid-stream."""
        for key in self.streams:
            if key[0] != epoch or key in self.shifted_done:
                continue
            self.shifted_done.add(key)
            for start in range(len(self.streams[key]) - WINDOW_SAMPLES + 1):
                self.add(key, start, False)


class Expectations:
    """Lines a test writes: word gaps, pool resets and window verdicts."""

    def __init__(self, path):
        self.drops = defaultdict(set)  # (epoch, func) -> word positions dropped
        self.cuts = defaultdict(list)  # (epoch, func) -> cycles of a zeroize or FLR
        self.lines = []
        if not path or not Path(path).exists():
            return
        for line in Path(path).read_text().splitlines():
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "DROP":
                epoch, func, index = (int(x) for x in fields[1:4])
                self.drops[(epoch, func)].add(index)
            elif fields[0] == "CUT":
                epoch, func, cycle = (int(x) for x in fields[1:4])
                self.cuts[(epoch, func)].append(cycle)
            else:
                self.lines.append(fields)


def read_completions(path):
    """Return {(epoch, func): [(first_cycle, [words], kind)]} in arrival order, and the counts.

    The kind is the last word of a line: "ring" for a ring entry written to
    host memory, "seed" for a seed given on the seed port, and a window
    completion otherwise.
    """
    streams = defaultdict(list)
    counts = defaultdict(int)
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields or fields[0] != "E":
            continue
        kind = fields[8] if len(fields) > 8 else "window"
        counts[kind] += 1
        data = bytes.fromhex(fields[7]) if fields[7] != "-" else b""
        words = [data[i:i + WORD_BYTES] for i in range(0, len(data), WORD_BYTES)]
        streams[(int(fields[1]), int(fields[2]))].append((int(fields[4]), words, kind))
    return streams, counts


class Checker:
    def __init__(self, index, expect):
        self.index = index
        self.expect = expect
        self.problems = []
        self.used = {}
        self.blocks = 0
        self.unaligned = 0
        self.partial = 0
        self.per_epoch = defaultdict(int)
        self.per_func = defaultdict(int)
        self.delivered = defaultdict(list)  # (epoch, source) -> starts of whole digests
        self.touched = defaultdict(list)  # the same for digests with any word delivered
        self.by_first = {}
        self.by_word = {}
        self.word_used = {}  # (digest, position) -> where, for functions with rings

    def first_words(self, epoch):
        if epoch not in self.by_first:
            table = defaultdict(list)
            for digest, window in self.index.digests.items():
                if window[0] == epoch:
                    table[digest[:WORD_BYTES]].append(digest)
            self.by_first[epoch] = table
        return self.by_first[epoch]

    @staticmethod
    def agreement(digest, position, words):
        """How many of the words continue the digest from the given position."""
        count = 0
        for word in words:
            at = position + count
            if at >= DIGEST_WORDS or digest[WORD_BYTES * at:WORD_BYTES * (at + 1)] != word:
                break
            count += 1
        return count

    # With every sample offset indexed, a 32-bit word can start a wrong digest
    # by chance, so the candidate that the following words continue is taken
    def find_start(self, epoch, word, following=()):
        for attempt in range(2):
            found = self.first_words(epoch).get(word, [])
            fresh = [d for d in found if d not in self.used]
            if fresh:
                words = [word, *following]
                return max(fresh, key=lambda d: self.agreement(d, 0, words)), None
            if found:
                return None, self.used[found[0]]
            if attempt == 0:
                self.index.add_every_offset(epoch)
                self.by_first.pop(epoch, None)
        return None, None

    # Judged on the first word, so that part of a faulty window is caught too
    def begin(self, where, digest):
        window = self.index.digests[digest]
        self.used[digest] = where
        self.touched[(window[0], window[1])].append(window[2])
        verdict = self.index.verdict(digest)
        if verdict:
            self.problems.append(f"{where}: window at sample {window[2]} of source {window[1]} "
                                 f"fails the {verdict} test")

    def finish(self, digest, func):
        window = self.index.digests[digest]
        self.delivered[(window[0], window[1])].append(window[2])
        self.blocks += 1
        self.unaligned += not window[4]
        self.per_epoch[window[0]] += 1
        self.per_func[func] += 1

    def follow(self, epoch, func, completions):
        """Follow one function's words through consecutive digests.

        A new digest starts after the eighth word of the last one, or at the
        first word of a completion that left after a pool reset (zeroize or
        FLR), which discards the rest of the digest then in the pool.
        """
        gaps = self.expect.drops.get((epoch, func), set())
        resets = sorted(self.expect.cuts.get((epoch, func), []))
        digest = None
        position = DIGEST_WORDS
        word_index = 0
        restarts = 0
        for number, (first_cycle, words, _) in enumerate(completions):
            allowed = len([c for c in resets if c <= first_cycle]) - restarts
            where = f"epoch {epoch} function {func} completion {number}"
            for offset, word in enumerate(words):
                while word_index in gaps:
                    if digest is None or position >= DIGEST_WORDS:
                        self.problems.append(f"{where}: dropped word {word_index} starts a digest")
                    position += 1
                    word_index += 1
                    if position == DIGEST_WORDS and digest is not None:
                        self.finish(digest, func)
                word_index += 1
                if digest is not None and position < DIGEST_WORDS:
                    if digest[WORD_BYTES * position:WORD_BYTES * (position + 1)] == word:
                        position += 1
                        if position == DIGEST_WORDS:
                            self.finish(digest, func)
                        continue
                    if offset == 0 and allowed > 0:
                        restarts += 1
                        allowed -= 1
                    else:
                        self.problems.append(f"{where}: word {offset} is {word.hex()}, not word "
                                             f"{position} of the digest being delivered")
                        return
                digest, earlier = self.find_start(epoch, word, words[offset + 1:])
                if digest is None:
                    if earlier:
                        self.problems.append(f"{where}: word {offset} starts a digest already "
                                             f"delivered at {earlier}")
                    else:
                        self.problems.append(f"{where}: word {offset} ({word.hex()}) starts no "
                                             "logged digest")
                    return
                self.begin(where, digest)
                position = 1
        if digest is not None and 0 < position < DIGEST_WORDS:
            self.partial += 1
            return f"epoch {epoch} function {func}"
        return None

    def word_table(self, epoch):
        """Every word of the epoch's digests, with the digests and positions that hold it."""
        if epoch not in self.by_word:
            table = defaultdict(list)
            for digest, window in self.index.digests.items():
                if window[0] == epoch:
                    for position in range(DIGEST_WORDS):
                        table[digest[WORD_BYTES * position:WORD_BYTES * (position + 1)]].append(
                            (digest, position))
            self.by_word[epoch] = table
        return self.by_word[epoch]

    def fresh_places(self, epoch, word, anywhere):
        for attempt in range(2):
            places = [(d, p) for d, p in self.word_table(epoch).get(word, [])
                      if (d, p) not in self.word_used and (anywhere or p == 0)]
            if places or attempt == 1 or (epoch, "shifted") in self.by_word:
                return places
            self.index.add_every_offset(epoch)
            self.by_word.pop(epoch, None)
            self.by_word[(epoch, "shifted")] = True
        return []

    def follow_ring(self, epoch, func, chunks):
        """Follow a function whose words also leave in ring entries or seeds.

        Ring entries, seeds and window completions need not reach their
        destination in pool order, so a chunk may start anywhere in a digest.
        Inside a chunk the words follow the pool, and no digest word may be
        delivered twice. Digests with all eight words delivered count as
        blocks. With no window data beside them, every entry must be exactly
        two digests, and every seed the first 12 words of two digests.

        A seed takes 16 words and delivers the first 12, so the 4 words after
        it are marked used and may reach no one.
        """
        aligned = not any(words and kind == "window" for _, words, kind in chunks)
        for number, (_, words, kind) in enumerate(chunks):
            ring = kind == "ring"
            seed = kind == "seed"
            where = f"epoch {epoch} function {func} {'completion' if kind == 'window' else kind} {number}"
            digest = None
            position = 0
            for offset, word in enumerate(words):
                if digest is not None and position < DIGEST_WORDS:
                    expected = digest[WORD_BYTES * position:WORD_BYTES * (position + 1)]
                    if expected != word:
                        self.problems.append(f"{where}: word {offset} is {word.hex()}, not word "
                                             f"{position} of the digest being delivered")
                        break
                else:
                    choices = self.fresh_places(epoch, word, offset == 0)
                    if not choices:
                        taken = [self.word_used[c] for c in self.word_table(epoch).get(word, [])
                                 if c in self.word_used]
                        if taken:
                            self.problems.append(f"{where}: word {offset} already delivered at "
                                                 f"{taken[0]}")
                        else:
                            self.problems.append(f"{where}: word {offset} ({word.hex()}) is in "
                                                 "no logged digest")
                        break
                    digest, position = max(
                        choices, key=lambda c: self.agreement(c[0], c[1], words[offset:]))
                    if (ring or seed) and aligned and position != 0 and offset == 0:
                        self.problems.append(f"{where}: {kind} starts at word {position} of a "
                                             "digest")
                    if digest not in self.used:
                        self.begin(where, digest)
                    elif not self.used[digest].startswith(f"epoch {epoch} function {func} "):
                        self.problems.append(f"{where}: digest also delivered at "
                                             f"{self.used[digest]}")
                self.word_used[(digest, position)] = where
                position += 1
                if position == DIGEST_WORDS:
                    self.finish(digest, func)
            if ring and aligned and position != DIGEST_WORDS:
                self.problems.append(f"{where}: entry ends inside a digest")
            if seed and len(words) != SEED_WORDS:
                self.problems.append(f"{where}: seed of {len(words)} words")
            if seed and aligned and digest is not None and position != SEED_WORDS - DIGEST_WORDS:
                self.problems.append(f"{where}: seed ends at word {position} of a digest, not "
                                     f"{SEED_WORDS - DIGEST_WORDS}")
            if seed and digest is not None:
                for discarded in range(position, min(DIGEST_WORDS, position + SEED_TAKE_WORDS
                                                     - SEED_WORDS)):
                    if (digest, discarded) in self.word_used:
                        self.problems.append(f"{where}: word {discarded} of its last digest, "
                                             f"which the seed discards, delivered at "
                                             f"{self.word_used[(digest, discarded)]}")
                    self.word_used[(digest, discarded)] = f"{where} (discarded)"

    def expectation_lines(self):
        for fields in self.expect.lines:
            kind = fields[0]
            if kind == "LASTFAIL":
                self.last_fail(*(int(x) for x in fields[1:4]))
            elif kind == "AFTER":
                epoch, source, sample, count = (int(x) for x in fields[1:5])
                later = [s for s in self.delivered[(epoch, source)] if s >= sample]
                print(f"check_entropy: epoch {epoch} source {source}: {len(later)} blocks from "
                      f"windows after sample {sample}")
                if len(later) < count:
                    self.problems.append(f"AFTER: {len(later)} blocks of source {source} after "
                                         f"sample {sample}, at least {count} needed")
            elif kind == "DELIVERED":
                epoch, source, number = (int(x) for x in fields[1:4])
                if number * WINDOW_SAMPLES not in self.delivered[(epoch, source)]:
                    self.problems.append(f"DELIVERED: window {number} of source {source} in "
                                         f"epoch {epoch} never delivered")
                else:
                    print(f"check_entropy: epoch {epoch} source {source} window {number} "
                          "delivered")
            else:
                self.problems.append(f"unknown expectation line: {' '.join(fields)}")

    # The window must end on a run of exactly the cutoff and reach no function
    def last_fail(self, epoch, source, number):
        bits = self.index.streams.get((epoch, source), "")
        start = number * WINDOW_SAMPLES
        end = start + WINDOW_SAMPLES
        if len(bits) < end + 1:
            self.problems.append(f"LASTFAIL: window {number} of source {source} not logged")
            return
        run = bits[end - RCT_CUTOFF:end]
        shaped = (run == run[0] * RCT_CUTOFF and bits[end - RCT_CUTOFF - 1] != run[0]
                  and bits[end] != run[0])
        if not shaped:
            self.problems.append(f"LASTFAIL: window {number} of source {source} does not end "
                                 f"on a run of exactly {RCT_CUTOFF}")
        if any(start <= s < end for s in self.touched[(epoch, source)]):
            self.problems.append(f"LASTFAIL: window {number} of source {source} delivered")
        else:
            print(f"check_entropy: epoch {epoch} source {source} window {number} ends on a run "
                  f"of {RCT_CUTOFF}, not delivered")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--windows", default="windows.log")
    parser.add_argument("--entropy", default="entropy.log")
    parser.add_argument("--expect", help="word gaps, pool resets and window verdicts of a test")
    parser.add_argument("--min-blocks", type=int, default=0)
    parser.add_argument("--whole", action="store_true", help="no stream ends inside a digest")
    parser.add_argument("--expect-none", action="store_true", help="no entropy may be delivered")
    parser.add_argument("--epochs", type=int, default=0, help="blocks needed in this many epochs")
    args = parser.parse_args()

    index = WindowIndex(read_windows(args.windows))
    checker = Checker(index, Expectations(args.expect))
    checker.problems += check_health_include()
    completions, counts = read_completions(args.entropy)
    count, entries, seeds = counts["window"], counts["ring"], counts["seed"]
    for (epoch, func), stream in sorted(completions.items()):
        if any(kind != "window" for _, _, kind in stream):
            checker.follow_ring(epoch, func, stream)
            continue
        open_digest = checker.follow(epoch, func, stream)
        if open_digest and args.whole:
            checker.problems.append(f"{open_digest}: stream ends inside a digest")
    checker.expectation_lines()

    faulty = sum(1 for w in index.digests.values() if w[3] and w[4])
    print(f"check_entropy: {index.logged} windows logged ({index.injected} with injected faults, "
          f"{faulty} failing a health test), {count} window completions, {entries} ring entries, "
          f"{seeds} seeds, {checker.blocks} blocks "
          f"matched ({checker.unaligned} off the aligned grid), {checker.partial} streams end "
          "inside a block")
    if checker.per_func:
        counts = " ".join(f"{f}:{checker.per_func[f]}" for f in sorted(checker.per_func))
        print(f"check_entropy: blocks per function {counts}")
    if args.expect_none and checker.used:
        checker.problems.append("entropy delivered where none may be")
    if checker.blocks < args.min_blocks:
        checker.problems.append(f"{checker.blocks} blocks delivered, at least {args.min_blocks} "
                                "needed")
    epochs = len([e for e in checker.per_epoch if checker.per_epoch[e] > 0])
    if args.epochs and epochs < args.epochs:
        checker.problems.append(f"blocks delivered in {epochs} epochs, {args.epochs} needed")
    for problem in checker.problems[:40]:
        print(f"check_entropy: FAIL {problem}")
    if checker.problems:
        print(f"check_entropy: {len(checker.problems)} problems")
        return 1
    print("check_entropy: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
