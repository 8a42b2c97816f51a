#!/usr/bin/env python3
"""Worst setup slack per top-level instance from a synthesis endpoint report."""
import re
import sys

worst = {}
count = 0
pattern = re.compile(r'^Endpoint (\S+), slack (-?[0-9.]+)')
with open(sys.argv[1]) as report:
    for line in report:
        match = pattern.match(line)
        if not match:
            continue
        count += 1
        pin, slack = match.group(1), float(match.group(2))
        unit = pin.split('.')[0]
        if '.' not in pin or not unit.startswith('u_'):
            unit = 'top'
        if unit not in worst or slack < worst[unit]:
            worst[unit] = slack
if count == 0:
    sys.exit('unit_slack: no endpoint lines in ' + sys.argv[1])
for unit in sorted(worst, key=worst.get):
    print(f'{unit:12s} {worst[unit]:9.1f} ps')
print(f'({count} worst endpoints read; a unit not listed has more slack than the last of them)')
