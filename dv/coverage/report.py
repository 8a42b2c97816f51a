#!/usr/bin/env python3
import argparse
import os
import re
import sys
from collections import defaultdict

LIMIT = 90.0


def read_points(path, errors):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if line.startswith("# SystemC::Coverage-") or not line:
                continue
            key, _, count = line.rpartition("' ")
            if not line.startswith("C '") or not count.isdigit():
                errors.append(f"{path}:{number}: line not understood")
                continue
            fields = {}
            for item in key[3:].split("\x01"):
                name, _, value = item.partition("\x02")
                if name:
                    fields[name] = value
            if "f" not in fields or not fields.get("l", "").isdigit():
                errors.append(f"{path}:{number}: point without a file or line")
                continue
            fields["count"] = int(count)
            points.append(fields)
    return points


def span(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, root, known_tests):
    files = {}
    tests = []
    errors = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                errors.append(f"{path}:{number}: an exclusion needs a reason")
                continue
            target, where, reason = fields
            if target == "test":
                if where not in known_tests:
                    errors.append(f"{path}:{number}: no test {where}")
                tests.append((where, reason))
                continue
            if not os.path.isfile(os.path.join(root, target)):
                errors.append(f"{path}:{number}: no file {target}")
                continue
            if where != "all" and not re.fullmatch(r"\d+(-\d+)?(,\d+(-\d+)?)*", where):
                errors.append(f"{path}:{number}: lines {where} not understood")
                continue
            lines = None if where == "all" else span(where)
            with open(os.path.join(root, target), encoding="utf-8", errors="replace") as source:
                length = sum(1 for _ in source)
            if lines and max(lines) > length:
                errors.append(f"{path}:{number}: {target} has only {length} lines")
                continue
            if target in files and (files[target] is None or lines is None):
                lines = None
            elif target in files:
                lines = files[target] | lines
            files[target] = lines
    return files, tests, errors


def cover_names(path):
    with open(path, encoding="utf-8") as source:
        text = source.read()
    return re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", text, re.M)


def plan_covers(path):
    """Cover point names in the first column of the test plan's cover point table."""
    with open(path, encoding="utf-8") as plan:
        text = plan.read()
    section = re.search(r"^Cover points\n=+\n(.*?)(?=^\S[^\n]*\n=+\n|\Z)", text, re.M | re.S)
    if not section:
        return None
    names = []
    column = None
    for line in section.group(1).splitlines():
        row = re.match(r"^   \* - (.*)", line)
        if row:
            column = 0
            names += re.findall(r"\bc_\w+", row.group(1))
        elif re.match(r"^     - ", line):
            column = 1
        elif column == 0 and line.startswith("       "):
            names += re.findall(r"\bc_\w+", line)
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point figures of the RTL")
    parser.add_argument("data")
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", nargs="+", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--plan", required=True, help="test plan with the cover point table")
    parser.add_argument("--tests", nargs="+", required=True, help="every test of the suite")
    parser.add_argument("--runs", nargs="+", required=True, help="coverage data of each test")
    args = parser.parse_args()

    root = os.path.realpath(args.root)
    excluded, skipped_tests, errors = read_exclusions(args.exclusions, root, set(args.tests))
    cover_files = {os.path.relpath(os.path.realpath(path), root) for path in args.covers}
    planned = plan_covers(args.plan)
    if not planned:
        errors.append(f"{args.plan}: no cover point table found")
        planned = []

    # MERGE INSTANCES
    # A point is one source position, and its count adds up over instances and tests.
    merged = defaultdict(int)
    user = defaultdict(int)
    for point in read_points(args.data, errors):
        rel = os.path.relpath(os.path.normpath(os.path.join(root, point["f"])), root)
        kind = point.get("t", "")
        if kind == "user":
            if rel in cover_files:
                user[(rel, point.get("o", ""))] += point["count"]
            continue
        if not rel.startswith("rtl/"):
            continue
        if kind not in ("line", "branch"):
            errors.append(f"{rel}:{point['l']}: point of unknown type {kind!r}")
            continue
        key = (rel, int(point["l"]), point.get("n", ""), kind, point.get("o", ""), point.get("S", ""))
        merged[key] += point["count"]

    # TESTS THAT HIT EACH COVER POINT
    hit_by = defaultdict(list)
    for path in sorted(args.runs):
        test = os.path.basename(os.path.dirname(path))
        seen = set()
        for point in read_points(path, errors):
            if point.get("t") != "user" or point["count"] == 0:
                continue
            rel = os.path.relpath(os.path.normpath(os.path.join(root, point.get("f", ""))), root)
            seen.add((rel, point.get("o", "")))
        for name in seen:
            hit_by[name].append(test)

    # An exclusion by line claims that no test can reach it
    for (rel, line, _column, _kind, _label, _lines), count in merged.items():
        skip = excluded.get(rel)
        if skip and line in skip and count > 0:
            errors.append(f"{rel}:{line} is excluded but was reached {count} times")

    # LINES AND BRANCHES
    line_hits = defaultdict(dict)
    branches = defaultdict(list)
    for (rel, line, _column, kind, label, lines), count in merged.items():
        skip = excluded.get(rel, set())
        if rel in excluded and skip is None:
            continue
        for number in span(lines) | {line}:
            if number not in skip:
                hits = line_hits[rel]
                hits[number] = hits.get(number, False) or count > 0
        if (kind == "branch" or label == "case") and line not in skip:
            branches[rel].append((line, label, count))

    def unit_of(rel):
        parts = rel.split("/")
        return parts[1] if len(parts) > 2 else "top"

    units = defaultdict(lambda: [0, 0, 0, 0])
    for rel, hits in line_hits.items():
        figures = units[unit_of(rel)]
        figures[0] += sum(hits.values())
        figures[1] += len(hits)
    for rel, points in branches.items():
        figures = units[unit_of(rel)]
        figures[2] += sum(1 for point in points if point[2] > 0)
        figures[3] += len(points)

    report = []
    report.append(f"{'unit':8} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")

    def row(name, figures):
        lines = f"{figures[0]}/{figures[1]}"
        branches = f"{figures[2]}/{figures[3]}"
        return (f"{name:8} {lines:>13} {percent(figures[0], figures[1]):6.1f} "
                f"{branches:>13} {percent(figures[2], figures[3]):6.1f}")

    total = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        total = [a + b for a, b in zip(total, figures)]
        report.append(row(unit, figures))
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    report.append(row("total", total))

    # EXCLUSIONS
    report.append("")
    report.append("excluded: " + (", ".join(
        f"{rel} {'all' if lines is None else f'{len(lines)} lines'}" for rel, lines in sorted(excluded.items())
    ) or "nothing"))
    for test, reason in skipped_tests:
        report.append(f"test not run: {test} ({reason})")

    # COVER POINTS
    report.append("")
    missing = []
    report.append(f"{'cover point':36} {'count':>10}  tests")
    declared = set()
    for path in sorted(args.covers):
        rel = os.path.relpath(os.path.realpath(path), root)
        for name in cover_names(path):
            declared.add(name)
            count = user.get((rel, name))
            shown = "not built" if count is None else str(count)
            tests = hit_by.get((rel, name), [])
            listed = " ".join(tests[:4]) + (f" and {len(tests) - 4} more" if len(tests) > 4 else "")
            report.append(f"{name:36} {shown:>10}  {listed}".rstrip())
            if not count:
                missing.append(name)

    # UNCOVERED
    uncovered = []
    for rel in sorted(branches):
        missed = sorted({(line, label) for line, label, count in branches[rel] if count == 0})
        for line, label in missed:
            uncovered.append(f"{unit_of(rel):6} {rel}:{line} {label}")
    for rel in sorted(line_hits):
        for number in sorted(line_hits[rel]):
            if not line_hits[rel][number]:
                uncovered.append(f"{unit_of(rel):6} {rel}:{number} line")
    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as listing:
        listing.write("\n".join(uncovered) + "\n")

    for name in planned:
        if name not in declared:
            errors.append(f"cover point {name} of the test plan is in no checker")
    if not units:
        errors.append("no line or branch points under rtl")
    if not declared:
        errors.append("no cover points in the checkers")
    report.append(f"cover points hit: {len(declared) - len(missing)} of {len(declared)}")

    verdict = []
    if line_pct < LIMIT:
        verdict.append(f"line coverage {line_pct:.1f}% is below {LIMIT:.0f}%")
    if branch_pct < LIMIT:
        verdict.append(f"branch coverage {branch_pct:.1f}% is below {LIMIT:.0f}%")
    if missing:
        verdict.append(f"{len(missing)} cover points not hit: " + ", ".join(missing))
    verdict.extend(errors[:20])
    if len(errors) > 20:
        verdict.append(f"and {len(errors) - 20} more errors")

    report.append("")
    report.append(f"uncovered lines and branches: {os.path.join(args.out, 'uncovered.txt')}")
    report.extend(verdict or ["coverage passed"])
    text = "\n".join(report)
    print(text)
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as summary:
        summary.write(text + "\n")
    return 1 if verdict else 0


if __name__ == "__main__":
    sys.exit(main())
