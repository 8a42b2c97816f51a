#!/usr/bin/env python3
import argparse
import bisect
import sys
from collections import defaultdict
from pathlib import Path

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

# Codes of the engine's interface specification
OK, BUSY, NOT_INST, NO_ENTROPY, ABORTED, FAILED, BAD = range(7)
SEED_OK = 0
OP_INST, OP_RESEED, OP_GEN, OP_UNINST = 1, 2, 3, 4
INSTANCES = 33
MAX_COUNT = 256
INTERVAL_RESET = 0x10000
TIMEOUT_RESET = 4096
ADDR_INTERVAL_LO, ADDR_INTERVAL_HI, ADDR_TIMEOUT = 0x008, 0x00C, 0x010

MASK128 = (1 << 128) - 1
SEEDLEN = 384


# CTR_DRBG, SP 800-90A Rev. 1 section 10.2.1, AES-256 without derivation function
def encrypt_counter(key, v, n):
    """AES(Key, V+1) to AES(Key, V+n) as integers."""
    data = b"".join(((v + i) & MASK128).to_bytes(16, "big") for i in range(1, n + 1))
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    out = encryptor.update(data) + encryptor.finalize()
    return [int.from_bytes(out[16 * i:16 * i + 16], "big") for i in range(n)]


def drbg_update(key, v, provided):
    a, b, c = encrypt_counter(key, v, 3)
    temp = ((a << 256) | (b << 128) | c) ^ provided
    return (temp >> 128).to_bytes(32, "big"), temp & MASK128


class Instance:
    def __init__(self):
        self.zero()

    def zero(self):
        self.key = bytes(32)
        self.v = 0
        self.counter = 0

    def instantiate(self, seed, personal):
        self.zero()
        self.key, self.v = drbg_update(self.key, self.v, seed ^ personal)
        self.counter = 1

    def reseed(self, seed, additional):
        self.key, self.v = drbg_update(self.key, self.v, seed ^ additional)
        self.counter = 1

    def generate(self, count, additional):
        if additional is not None:
            self.key, self.v = drbg_update(self.key, self.v, additional)
        blocks = encrypt_counter(self.key, self.v, count)
        self.v = (self.v + count) & MASK128
        self.key, self.v = drbg_update(self.key, self.v, additional or 0)
        self.counter += 1
        return blocks


# LOGS
class Command:
    def __init__(self, cycle, first, beats, string):
        self.cycle = cycle
        self.first = first
        self.beats = beats
        self.string = string
        self.op = first & 0x7
        self.inst = (first >> 8) & 0x3F
        self.tag = (first >> 16) & 0xFF
        self.count = (first >> 32) & 0x1FF
        self.pr = (first >> 48) & 1
        self.has_string = (first >> 49) & 1
        self.response = None

    def malformed(self):
        return (self.op not in (OP_INST, OP_RESEED, OP_GEN, OP_UNINST)
                or self.inst >= INSTANCES
                or self.beats != (4 if self.has_string else 1)
                or (self.op == OP_GEN and not 1 <= self.count <= MAX_COUNT)
                or (self.op == OP_UNINST and self.has_string))

    def describe(self):
        return (f"command at {self.cycle} (op {self.op}, instance {self.inst}, tag {self.tag}, "
                f"count {self.count}, pr {self.pr}, string {self.has_string})")


class Epoch:
    def __init__(self):
        self.commands = []
        self.beats = []  # (cycle, inst, tag, last, status, data)
        self.writes = []  # (cycle, addr, data)
        self.flr_ends = defaultdict(list)  # instance -> cycles flr_done fell
        self.requests = defaultdict(list)  # instance -> [(cycle, gen, seq)]
        self.answers = defaultdict(dict)  # instance -> seq -> answer
        self.reset_after = False  # a reset ended the epoch


class LogError(Exception):
    pass


def read_lines(path, kinds):
    """Yield split lines, and fail on a line of no known kind or a missing END."""
    if not Path(path).exists():
        raise LogError(f"{path}: missing")
    ended = False
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        if ended:
            raise LogError(f"{path}:{number}: line after END")
        if fields[0] == "END" and len(fields) == 2:
            ended = True
            continue
        if fields[0] not in kinds or len(fields) != kinds[fields[0]]:
            raise LogError(f"{path}:{number}: cannot parse '{line[:80]}'")
        try:
            yield fields[0], [int(fields[1]), int(fields[2])], fields
        except ValueError:
            raise LogError(f"{path}:{number}: cannot parse '{line[:80]}'") from None
    if not ended:
        raise LogError(f"{path}: no END line, the run did not finish")


PORT_KINDS = {"RESET": 3, "C": 6, "D": 3, "R": 8, "W": 5, "FLR": 5, "ERR": 5}
SEED_KINDS = {"Q": 6, "A": 10}


def read_logs(port_log, seed_log):
    epochs = defaultdict(Epoch)
    for kind, (epoch, cycle), f in read_lines(port_log, PORT_KINDS):
        e = epochs[epoch]
        if kind == "RESET" and epoch > 1:
            epochs[epoch - 1].reset_after = True
        if kind == "C":
            e.commands.append(Command(cycle, int(f[3], 16), int(f[4]), int(f[5], 16)))
        elif kind == "R":
            e.beats.append((cycle, int(f[3]), int(f[4]), int(f[5]), int(f[6]), int(f[7], 16)))
        elif kind == "W":
            e.writes.append((cycle, int(f[3], 16) & ~3, int(f[4], 16)))
        elif kind == "FLR":
            if f[4] not in ("req_rise", "req_fall", "done_rise", "done_fall"):
                raise LogError(f"{port_log}: unknown FLR event {f[4]}")
            if f[4] == "done_fall":
                e.flr_ends[int(f[3])].append(cycle)
    for kind, (epoch, cycle), f in read_lines(seed_log, SEED_KINDS):
        e = epochs[epoch]
        if kind == "Q":
            e.requests[int(f[3])].append((cycle, int(f[4]), int(f[5])))
        else:
            inst, seq = int(f[4]), int(f[6])
            if seq in e.answers[inst]:
                raise LogError(f"{seed_log}: two answers to request {seq} of instance {inst}")
            e.answers[inst][seq] = {"first": cycle, "last": int(f[3]), "gen": int(f[5]),
                                    "status": int(f[7]), "seed": int(f[9], 16)}
    return epochs


class Setting:
    """A register value over time, from the logged writes."""

    def __init__(self, writes, reset, build):
        self.cycles = [0]
        self.values = [reset]
        value = reset
        for cycle, addr, data in writes:
            changed = build(value, addr, data)
            if changed is not None:
                value = changed
                self.cycles.append(cycle)
                self.values.append(value)

    def at(self, cycle):
        """The value a write takes effect with in the cycle after it is taken."""
        return self.values[bisect.bisect_left(self.cycles, cycle) - 1]


def interval_write(value, addr, data):
    if addr == ADDR_INTERVAL_LO:
        return (value & ~0xFFFFFFFF) | data
    if addr == ADDR_INTERVAL_HI:
        return (value & 0xFFFFFFFF) | ((data & 0xFFFF) << 32)
    return None


def timeout_write(value, addr, data):
    return data & 0xFFFF if addr == ADDR_TIMEOUT else None


class Checker:
    def __init__(self):
        self.problems = []
        self.blocks = 0
        self.generates = 0
        self.seeds = 0
        self.commands = 0
        self.responses = 0

    def problem(self, text):
        self.problems.append(text)

    def group_responses(self, number, epoch):
        """Beats into responses, each matched to the latest unanswered command of its key."""
        by_key = defaultdict(list)
        for command in epoch.commands:
            by_key[(command.inst, command.tag)].append(command)
        responses = []
        open_beats = []
        for beat in epoch.beats:
            open_beats.append(beat)
            if not beat[3]:
                continue
            first_cycle, inst, tag = open_beats[0][0], open_beats[0][1], open_beats[0][2]
            if any((b[1], b[2]) != (inst, tag) for b in open_beats):
                self.problem(f"epoch {number}: beats of two responses mixed at {first_cycle}")
            candidates = [c for c in by_key[(inst, tag)]
                          if c.cycle < first_cycle and c.response is None]
            if not candidates:
                self.problem(f"epoch {number}: response at {first_cycle} for instance {inst} "
                             f"tag {tag} matches no command")
            else:
                command = candidates[-1]
                command.response = (first_cycle, open_beats)
                responses.append(command)
            open_beats = []
        if open_beats and not epoch.reset_after:
            self.problem(f"epoch {number}: response at {open_beats[0][0]} never ended")
        self.responses += len(responses)
        return responses

    def run_epoch(self, number, epoch):
        self.commands += len(epoch.commands)
        interval = Setting(epoch.writes, INTERVAL_RESET, interval_write)
        timeout = Setting(epoch.writes, TIMEOUT_RESET, timeout_write)
        responses = self.group_responses(number, epoch)
        closes = defaultdict(list)
        for command in epoch.commands:
            closes[command.inst].append(command.cycle)
        for inst in range(INSTANCES):
            events = [(c.response[0], 1, c) for c in responses if c.inst == inst]
            events += [(cycle, 0, None) for cycle in epoch.flr_ends[inst]]
            events.sort(key=lambda e: (e[0], e[1]))
            replay = Replay(self, number, inst, epoch, interval, timeout, closes[inst])
            for cycle, _, command in events:
                if command is None:
                    replay.flr_end(cycle)
                else:
                    replay.response(command)

    def summary(self, minimum):
        print(f"drbg_check: {self.commands} commands, {self.responses} responses, "
              f"{self.generates} generates, {self.seeds} seeds used, {self.blocks} blocks checked")
        if self.blocks < minimum:
            self.problem(f"{self.blocks} blocks checked, at least {minimum} needed")
        for text in self.problems[:40]:
            print(f"drbg_check: FAIL {text}")
        if self.problems:
            print(f"drbg_check: {len(self.problems)} problems")
            return 1
        print("drbg_check: passed")
        return 0


class Replay:
    """One instance's commands in the order they ran, with the seeds they used."""

    def __init__(self, checker, number, inst, epoch, interval, timeout, closes):
        self.checker = checker
        self.where = f"epoch {number} instance {inst}"
        self.state = Instance()
        self.requests = epoch.requests[inst]
        self.answers = epoch.answers[inst]
        self.interval = interval
        self.timeout = timeout
        self.closes = closes
        self.next_request = 0

    def problem(self, text):
        self.checker.problem(f"{self.where}: {text}")

    # An FLR zeroes the state and cancels every request sent before its end
    def flr_end(self, cycle):
        self.state.zero()
        while (self.next_request < len(self.requests)
               and self.requests[self.next_request][0] < cycle):
            self.next_request += 1

    def request_for(self, command, before):
        if self.next_request >= len(self.requests):
            return None
        sent, gen, seq = self.requests[self.next_request]
        if not command.cycle < sent < before:
            return None
        self.next_request += 1
        return sent, gen, seq

    def seed_for(self, command):
        first_cycle = command.response[0]
        request = self.request_for(command, first_cycle)
        if request is None:
            self.problem(f"{command.describe()}: used a seed, but no request was sent for it")
            return None
        sent, gen, seq = request
        answer = self.answers.get(seq)
        if answer is None or answer["status"] != SEED_OK:
            self.problem(f"{command.describe()}: used a seed, but request {seq} had no OK answer")
            return None
        if answer["gen"] != gen or answer["last"] - sent > self.timeout.at(sent):
            self.problem(f"{command.describe()}: request {seq} was answered late or with "
                         "the wrong generation bit")
            return None
        self.checker.seeds += 1
        return answer["seed"]

    # A double error may end the command on either side of its seed request
    def skip_request(self, command):
        later = [c for c in self.closes if c > command.cycle]
        self.request_for(command, min([command.response[0]] + later[:1]))

    def response(self, command):
        beats = command.response[1]
        status = beats[-1][4]
        if command.malformed() or (len(beats) == 1 and status in (BUSY, BAD, ABORTED)):
            return
        if status == FAILED:
            self.skip_request(command)
            return
        if status == NOT_INST:
            return
        additional = command.string if command.has_string else None
        reseeds = command.op in (OP_INST, OP_RESEED) or (
            command.op == OP_GEN and (command.pr or self.state.counter > self.interval.at(
                command.cycle)))
        if status == NO_ENTROPY:
            if not reseeds or self.request_for(command, command.response[0]) is None:
                self.problem(f"{command.describe()}: NO_ENTROPY without a seed request")
            return
        if status not in (OK, ABORTED):
            self.problem(f"{command.describe()}: unexpected status {status}")
            return

        seed = self.seed_for(command) if reseeds else None
        if reseeds and seed is None:
            return
        if command.op == OP_INST:
            self.state.instantiate(seed, command.string if command.has_string else 0)
        elif command.op == OP_RESEED:
            self.state.reseed(seed, additional or 0)
        elif command.op == OP_UNINST:
            self.state.zero()
        else:
            self.generate(command, beats, seed, additional)

    def generate(self, command, beats, seed, additional):
        self.checker.generates += 1
        if seed is not None:
            self.state.reseed(seed, additional or 0)
            additional = None
        blocks = self.state.generate(command.count, additional)
        data = [b[5] for b in beats if b[4] == OK]
        if beats[-1][4] == OK and len(data) != command.count:
            self.problem(f"{command.describe()}: {len(data)} data beats")
        for index, (seen, expected) in enumerate(zip(data, blocks)):
            if seen != expected:
                self.problem(f"{command.describe()}: block {index} is {seen:032x}, "
                             f"expected {expected:032x}")
                return
            self.checker.blocks += 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--port", default="drbg_port.log")
    parser.add_argument("--seeds", default="drbg_seed.log")
    parser.add_argument("--min-blocks", type=int, default=1)
    args = parser.parse_args()
    checker = Checker()
    try:
        epochs = read_logs(args.port, args.seeds)
    except LogError as error:
        print(f"drbg_check: FAIL {error}")
        return 1
    for number in sorted(epochs):
        checker.run_epoch(number, epochs[number])
    return checker.summary(args.min_blocks)


if __name__ == "__main__":
    sys.exit(main())
