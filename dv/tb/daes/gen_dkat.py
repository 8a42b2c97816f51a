#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import gen_drbg_kat as kat  # noqa: E402

KAT_INSTANCE = 33
OP_INSTANTIATE = 1
OP_RESEED = 2
OP_GENERATE = 3
STATUS_OK = 0


def first_beat(opcode, tag, count, with_string):
    return opcode | KAT_INSTANCE << 8 | tag << 16 | count << 32 | int(with_string) << 49


def beats(data):
    return [int.from_bytes(data[i:i + kat.BLOCK], "big") for i in range(0, len(data), kat.BLOCK)]


def line(flags, data):
    # Flags above the 128-bit beat, read by the bench as one 132-bit word
    return f"{flags:01x}{data:032x}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("outdir")
    args = parser.parse_args()
    out = Path(args.outdir)

    values, gen1, gen2 = kat.kat_values()
    commands = [
        (first_beat(OP_INSTANTIATE, 0, 0, True), values["PERS"]),
        (first_beat(OP_GENERATE, 1, kat.GEN_BLOCKS, False), b""),
        (first_beat(OP_RESEED, 2, 0, True), values["ADD1"]),
        (first_beat(OP_GENERATE, 3, kat.GEN_BLOCKS, True), values["ADD2"]),
    ]

    # Command beats: bit 1 sop, bit 0 eop
    cmd_lines = []
    for first, string in commands:
        rest = beats(string)
        cmd_lines.append(line(2 | (0 if rest else 1), first))
        for index, beat in enumerate(rest):
            cmd_lines.append(line(1 if index == len(rest) - 1 else 0, beat))

    # Response beats: bit 3 last, bits 2:0 status
    rsp_lines = [line(8 | STATUS_OK, 0)]
    rsp_lines += [line((8 if i == len(gen1) - 1 else 0) | STATUS_OK, beats(b)[0])
                  for i, b in enumerate(gen1)]
    rsp_lines.append(line(8 | STATUS_OK, 0))
    rsp_lines += [line((8 if i == len(gen2) - 1 else 0) | STATUS_OK, beats(b)[0])
                  for i, b in enumerate(gen2)]

    seed_lines = [f"{b:032x}" for b in beats(values["SEED1"]) + beats(values["SEED2"])]

    (out / "commands.hex").write_text("\n".join(cmd_lines) + "\n")
    (out / "responses.hex").write_text("\n".join(rsp_lines) + "\n")
    (out / "seeds.hex").write_text("\n".join(seed_lines) + "\n")
    (out / "counts.txt").write_text(f"{len(cmd_lines)} {len(rsp_lines)}\n")


if __name__ == "__main__":
    main()
