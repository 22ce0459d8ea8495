#!/usr/bin/env bash
# Coverage report of a merged run: coverage_report.sh OUT_DIR EXCLUSIONS
# Prints the RTL line, branch and toggle figures, the covergroup bins and the
# test results. Fails below the line or branch target, on a test without
# data, on an unreadable line of the data or the exclusion list, and on an
# exclusion whose lines no longer read as the row says.
set -u
PYTHONPATH=$(dirname "$0") python3 - "$1" "${2:-dv/coverage/exclusions.tsv}" <<'PY'
import collections, glob, os, pathlib, re, sys

out, excl_path = sys.argv[1:]
target = 90.0
status = 0

# Exclusions, each still on the code its reason names
from coverage_exclusions import read as read_exclusions
exclusions, problems = read_exclusions(pathlib.Path(excl_path))
for problem in problems:
    print(f'FAIL {problem}')
    status = 1

def excluded(path, line, kind):
    return any(path == f and low <= line <= high and k in (kind, 'all')
               for f, low, high, k in exclusions)

# Points of the merged data
point = re.compile(r"^C '(.*)' (\d+)$")
lines = {}
branches = {}
toggles = {}
bins = collections.OrderedDict()
for number, text in enumerate(open(os.path.join(out, 'merged.dat')), 1):
    if text.startswith('#'):
        continue
    m = point.match(text.rstrip('\n'))
    if not m:
        print(f'FAIL merged.dat line {number} not read')
        status = 1
        continue
    fields = dict(item.split('\x02', 1) for item in m.group(1).split('\x01') if item)
    count = int(m.group(2))
    kind = fields.get('t')
    path = fields.get('f', '')
    if kind == 'covergroup':
        bins[fields['h']] = bins.get(fields['h'], 0) + count
        continue
    if '/rtl/' not in '/' + path:
        continue
    path = path[path.rindex('rtl/'):]
    line = int(fields.get('l', 0))
    if kind == 'line':
        for span in fields.get('S', str(line)).split(','):
            low, _, high = span.partition('-')
            for n in range(int(low), int(high or low) + 1):
                if not excluded(path, n, 'line'):
                    lines[(path, n)] = lines.get((path, n), 0) + count
    elif kind == 'branch' and not excluded(path, line, 'branch'):
        key = (path, line, fields.get('n', ''), fields.get('o', ''))
        branches[key] = branches.get(key, 0) + count
    elif kind == 'toggle' and not excluded(path, line, 'toggle'):
        key = (path, fields.get('h', ''), fields.get('o', ''))
        toggles[key] = toggles.get(key, 0) + count

def figure(points):
    hit = sum(1 for c in points.values() if c)
    return hit, len(points), 100.0 * hit / max(len(points), 1)

# Tests
results = sorted(glob.glob(os.path.join(out, 'results', '*.result')))
verdicts = collections.Counter()
for result in results:
    text = open(result).read().strip()
    verdicts[text.split(' ')[0]] += 1
    name = os.path.basename(result)[len('top_'):-len('.result')]
    if not os.path.exists(os.path.join(out, 'data', name + '.dat')):
        print(f'FAIL top_{name}: no coverage data ({text})')
        status = 1
    if not text.startswith('PASS'):
        print(text)
print(f'tests: {len(results)} run, {verdicts["PASS"]} passed, {verdicts["KNOWN"]} known failures, '
      f'{verdicts["FAIL"]} failed')

# RTL figures by file
files = sorted({key[0] for key in lines} | {key[0] for key in branches})
print(f'{"file":34} {"lines":>15} {"branches":>15} {"toggles":>17}')
for path in files:
    row = []
    for points in (lines, branches, toggles):
        hit, total, pct = figure({k: c for k, c in points.items() if k[0] == path})
        row.append(f'{hit}/{total} {pct:5.1f}%')
    print(f'{path:34} {row[0]:>15} {row[1]:>15} {row[2]:>17}')
totals = [figure(points) for points in (lines, branches, toggles)]
print('RTL total: lines {}/{} ({:.1f} %), branches {}/{} ({:.1f} %), toggles {}/{} ({:.1f} %)'.format(
    *totals[0], *totals[1], *totals[2]))

# Holes, in full, to a file
with open(os.path.join(out, 'holes.txt'), 'w') as holes:
    for (path, n), c in sorted(lines.items()):
        if not c:
            holes.write(f'line {path}:{n}\n')
    for (path, n, _, arm), c in sorted(branches.items()):
        if not c:
            holes.write(f'branch {path}:{n} {arm}\n')

# Covergroup bins
hit_bins = sum(1 for c in bins.values() if c)
print(f'covergroup bins: {hit_bins}/{len(bins)} hit')
for name, c in bins.items():
    print(f'  {name:60} {c}')
if not bins:
    print('FAIL no covergroup bins in the data')
    status = 1

for label, (hit, total, pct) in (('lines', totals[0]), ('branches', totals[1])):
    if pct < target:
        print(f'BELOW TARGET RTL {label} {pct:.1f} % against {target:.0f} %')
        status = 1
sys.exit(status)
PY
