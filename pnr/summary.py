#!/usr/bin/env python3
"""One line of layout figures for a unit from the flow's metrics and logs."""
import json
import re
import sys
from pathlib import Path

work, unit = Path(sys.argv[1]), sys.argv[2]
logs = work / 'logs' / 'asap7' / unit / 'base'


def metrics(name):
    path = logs / name
    return json.loads(path.read_text()) if path.exists() else {}


final = metrics('6_report.json')
route = metrics('5_2_route.json')

# Open nets, and the worst slack over the clock and reset groups, from the
# sign-off run of each corner. A run that read a Liberty view of the other
# corner counts as missing, so BC comes from the FF Liberty alone.
CORNERS = ('WC', 'BC')
FOREIGN_VIEW = {'WC': '_FF_', 'BC': '_SS_'}
corners = {}
unrouted = None
for corner in CORNERS:
    signoff_log = work / f'signoff_{corner}.log'
    if not signoff_log.exists():
        continue
    tables = None
    foreign = False
    for line in signoff_log.read_text().splitlines():
        match = re.match(r'^liberty (\S+)', line)
        if match:
            foreign = foreign or FOREIGN_VIEW[corner] in match.group(1)
            continue
        match = re.match(r'^nets \d+ unrouted (\d+)', line)
        if match:
            unrouted = max(unrouted or 0, int(match.group(1)))
            continue
        match = re.match(r'^corner (\S+)', line)
        if match:
            tables = [] if match.group(1) == corner and not foreign else None
            corners[corner] = tables
            continue
        if tables is None:
            continue
        if line.startswith('Group'):
            tables.append([])
            continue
        match = re.match(r'^\S+\s+(-?[0-9.]+)$', line)
        if match and tables:
            tables[-1].append(float(match.group(1)))

minutes = '?'
flow_log = work / 'flow.log'
if flow_log.exists():
    match = re.search(r'^real\s+(\d+)m([0-9.]+)s', flow_log.read_text(), re.M)
    if match:
        minutes = f'{int(match.group(1)) + float(match.group(2)) / 60:.1f}'

drc = route.get('detailedroute__route__drc_errors')
routed = unrouted == 0 and bool(final) and (work / 'results' / 'asap7' / unit / 'base' / '6_final.odb').exists()
fields = [
    f'{unit:8}',
    'routed' if routed else f"not-routed ({'?' if unrouted is None else unrouted} open nets)",
    f"drc {'?' if drc is None else drc}",
    f"cells {final.get('finish__design__instance__count__stdcell', '?')}",
    f"macros {final.get('finish__design__instance__count__macros', '?')}",
    f"area {final.get('finish__design__instance__area', 0):.0f}um2",
]
slacks = []
for name in CORNERS:
    tables = corners.get(name) or []
    setup = min(tables[0]) if len(tables) > 0 and tables[0] else float('nan')
    hold = min(tables[1]) if len(tables) > 1 and tables[1] else float('nan')
    slacks += [setup, hold]
    fields.append(f'{name} setup {setup:.1f} hold {hold:.1f}')
fields.append(f'{minutes} min')
print('  '.join(fields))

# Signed off: routed, no DRC error, and both corners met (NaN fails too)
met = all(slack >= 0 for slack in slacks)
sys.exit(0 if routed and drc == 0 and met else 1)
