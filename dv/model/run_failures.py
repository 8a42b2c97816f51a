#!/usr/bin/env python3
import difflib
import pathlib
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent

# model, anchor, text in the first line after the anchor, its replacement,
# property expected to fail (None where the model is expected to pass)
MUTANTS = [
    ("atc_xlat", 'rule "translation completion"',
     "slots[s].gen = g & ", "",
     "late completion matched a live request"),
    ("atc_xlat", 'rule "translation timeout"',
     "late := true", "late := false",
     "quarantined slot answered on time"),
    ("atc_xlat", 'rule "issue translation request"',
     "slots[s].gen := g;", "",
     "completion for a live request discarded"),
    ("atc_xlat", 'rule "translation completion"',
     "if status = CPL_SUCCESS then", "if true then",
     "write without a granted translation"),
    ("atc_xlat", 'rule "translation timeout"',
     "slots[s].state := SLOT_QUARANTINE;", "free_slot(s);",
     None),
    ("atc_xlat", 'rule "second timeout interval"',
     "slots[s].state = SLOT_QUARANTINE", "slots[s].state = SLOT_QUARANTINE & false",
     "every request slot frees"),
    ("atc_inval", 'rule "invalidate start"',
     "stale_page(inv_queue[0].func, inv_queue[0].page);", "",
     "write uses a translation after its invalidation completed"),
    ("atc_inval", 'rule "invalidate sweep start"',
     "clear_function(f);", "for p: page_t do clear_entry(f, p); endfor;",
     "write uses a translation after its invalidation completed"),
    ("atc_inval", 'rule "invalidate drained"',
     "inv_state = INV_DRAIN & drain_done()", "inv_state = INV_DRAIN",
     "write uses a translation after its invalidation completed"),
    ("atc_inval", 'rule "invalidate drained"',
     "& drain_done()", "& false",
     "every invalidation completes"),
    ("atc_inval", 'rule "invalidate completion sent"',
     "inv_count := inv_count - 1;", "",
     "invalidate completion not expected"),
    ("atc_inval", "function rx_can_accept",
     "inv_count < INV_DEPTH | !inv_pend[f][t]", "inv_count < INV_DEPTH",
     "invalidate accepted without waiting on TX"),
    ("atc_inval", 'rule "ats enable falls"',
     "drop_writes(f);", "",
     "write uses a translation from before an ATS enable fall"),
    ("atc_inval", 'rule "flr"',
     "mark_prefall(f);", "mark_prefall(f); for t: itag_t do inv_pend[f][t] := false; endfor;",
     "every invalidation completes"),
    ("atc_inval", 'rule "tx accepts write"',
     "write_count > 0", "write_count > 0 & inv_state = INV_IDLE",
     None),
    ("atc_pipe", "-- A clear reaches a final lookup",
     "if inv_state = INV_CLEAR then", "if false then",
     "write uses a translation after its invalidation completed"),
    ("atc_pipe", "-- A clear reaches a final lookup",
     "if final2.valid & final2.func = inv_func & out_count = OUT_DEPTH then", "if false then",
     "write uses a translation after its invalidation completed"),
    ("atc_pipe", "case INV_WAIT:",
     "if seq_after(oldest_q, inv_recorded) then", "if true then",
     "write uses a translation after its invalidation completed"),
    ("atc_pipe", "case INV_WAIT:",
     "if seq_after(oldest_q, inv_recorded) then", "if false then",
     "every invalidation completes"),
    ("atc_pipe", "if inv_from_queue then",
     "inv_count := inv_count - 1;", "",
     "invalidate completion not expected"),
    ("atc_pipe", 'rule "host takes posted tlp"',
     "m := txq[0];", "m := txq[tx_count - 1];",
     "invalidate completion not expected"),
    ("atc_pipe", "-- write-back, queued behind",
     "since_wb[f] := 0;", "since_wb[f] := 0; request_msix(f);",
     "MSI-X passed its write-back"),
    ("atc_pipe", "-- TX acceptance",
     "((candidate = 1 & out_count > 0)", "((candidate = 1 & out_count > 0 & inv_state != INV_WAIT)",
     None),
]


def mutate(text, anchor, old, new):
    lines = text.splitlines(keepends=True)
    start = next(i for i, line in enumerate(lines) if anchor in line)
    for i in range(start, len(lines)):
        if old in lines[i]:
            lines[i] = lines[i].replace(old, new, 1)
            return "".join(lines)
    raise ValueError(f"{old!r} not found after {anchor!r}")


def main():
    out = pathlib.Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    status = 0
    chosen = sys.argv[2:]
    for number, (model, anchor, old, new, expect) in enumerate(MUTANTS, 1):
        if chosen and model not in chosen:
            continue
        name = f"{model}_fail{number}"
        text = (HERE / f"{model}.m").read_text()
        changed = mutate(text, anchor, old, new)
        diff = [line for line in difflib.unified_diff(text.splitlines(), changed.splitlines(), lineterm="", n=0)
                if line[:1] in "+-" and line[:3] not in ("+++", "---")]
        assert len(diff) == 2, f"{name} changes more than one line"
        (out / f"{name}.m").write_text(changed)

        start = time.time()
        subprocess.run(["rumur", "--max-errors", "20", "--output", out / f"{name}.c", out / f"{name}.m"],
                       check=True, stdout=subprocess.DEVNULL)
        subprocess.run(["cc", "-std=c11", "-O2", "-mcx16", "-o", out / name, out / f"{name}.c", "-lpthread"],
                       check=True)
        try:
            run = subprocess.run([out / name], capture_output=True, text=True, timeout=300)
            log = run.stdout + run.stderr
        except subprocess.TimeoutExpired as stop:
            log = (stop.stdout or b"").decode() + "\nstopped at 300 s\n"
        (out / f"{name}.log").write_text(log)
        seconds = time.time() - start

        if expect is None:
            shown = "No error found" in log
            expect = "no error expected"
        else:
            shown = expect in log and "No error found" not in log
        if not shown:
            status = 1
        print(f"{name}: {'as expected' if shown else 'NOT AS EXPECTED'} ({expect}), "
              f"{diff[1][1:].strip() or 'line deleted'}, {seconds:.0f} s", flush=True)
    return status


if __name__ == "__main__":
    sys.exit(main())
