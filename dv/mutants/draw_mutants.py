#!/usr/bin/env python3
"""Draws one-line RTL faults for mutation testing and appends them to the table.

Lines are drawn with shuf from every unit's RTL, and each drawn line gets the
first operator of OPERATORS that applies to it. Existing rows are kept, so a
later draw only adds rows.
"""
import argparse
import csv
import glob
import os
import re
import subprocess

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, 'dv', 'mutants', 'mutants.tsv')

NOTE = ('# These rows are deliberate test bugs. Each is applied to a copy of the '
        'repository, never to the design itself, to show that its test fails.\n')

# Fixed operator list, tried in this order
OPERATORS = [
    ('==', '!='),
    ('!=', '=='),
    ('&&', '||'),
    ('||', '&&'),
    (' >= ', ' > '),
    (' > ', ' >= '),
    ("+ 1'b1", "- 1'b1"),
    ("- 1'b1", "+ 1'b1"),
    ("<= 1'b1;", "<= 1'b0;"),
    ("<= 1'b0;", "<= 1'b1;"),
    (' & ', ' | '),
    (' | ', ' & '),
    ('~', ''),
]

CONTROL_WORDS = re.compile(r'valid|ready|state|count|ptr|busy|done|free|grant|'
                           r'stall|pending|credit|_en\b|full|empty|last')

# The unit each file belongs to and the suite test that should catch its faults
UNITS = {
    'lg_regs': 'regs_unit', 'lg_reconf': 'regs_unit', 'lg_queue': 'queue_unit',
    'lg_index': 'index_unit', 'lg_track': 'track_unit', 'lg_fetch': 'fetch_unit',
    'lg_assemble': 'assemble_unit', 'lg_convert': 'fp_units',
    'lg_reduce': 'reduce_unit', 'lg_output': 'output_unit', 'lg_fp': 'fp_units',
    'lg_cache': 'cache_unit', 'lg_update': 'update_unit',
}


def unit_of(path):
    name = os.path.basename(path)
    for prefix in sorted(UNITS, key=len, reverse=True):
        if name.startswith(prefix):
            return prefix
    return None


def candidates():
    rows = []
    files = sorted(glob.glob(os.path.join(ROOT, 'rtl', '*.v')) +
                   glob.glob(os.path.join(ROOT, 'rtl', 'common', 'lg_fp_*.v')))
    for path in files:
        if unit_of(path) is None:
            continue
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split('//')[0]
                if not code.strip() or code.strip().startswith(('input', 'output', 'wire', 'reg', 'localparam', 'parameter')):
                    continue
                for old, new in OPERATORS:
                    if old in code:
                        rows.append((os.path.relpath(path, ROOT), number, text.rstrip('\n'), old, new))
                        break
    return rows


def shuffled(items, seed):
    listing = '\n'.join(str(i) for i in range(len(items))) + '\n'
    source = subprocess.run(['bash', '-c', f'yes {seed} | head -c 100000'],
                            capture_output=True).stdout
    with open('/tmp/lg_mutant_seed', 'wb') as handle:
        handle.write(source)
    order = subprocess.run(['shuf', '--random-source=/tmp/lg_mutant_seed'],
                           input=listing, capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in order.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--count', type=int, default=30)
    parser.add_argument('--seed', default='lagos-egr')
    parser.add_argument('--units', default='', help='comma-separated unit prefixes to draw from')
    args = parser.parse_args()

    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = list(csv.DictReader((line for line in handle if not line.startswith('#')), delimiter='\t'))
    taken = {(row['file'], row['line']) for row in existing}

    pool = [c for c in candidates() if (c[0], str(c[1])) not in taken]
    if args.units:
        wanted = args.units.split(',')
        pool = [c for c in pool if unit_of(c[0]) in wanted]
    units = sorted({unit_of(c[0]) for c in pool})
    per_unit = -(-args.count // max(1, len(units)))
    want_control = args.count // 2
    picked, used, control = [], {}, 0
    for path, number, text, old, new in shuffled(pool, args.seed):
        if len(picked) == args.count:
            break
        unit = unit_of(path)
        is_control = bool(CONTROL_WORDS.search(text))
        if used.get(unit, 0) >= per_unit:
            continue
        if is_control and control >= want_control:
            continue
        if not is_control and len(picked) - control >= args.count - want_control:
            continue
        used[unit] = used.get(unit, 0) + 1
        control += is_control
        picked.append((path, number, text, old, new, is_control))

    fields = ['id', 'file', 'line', 'kind', 'old', 'new', 'test', 'status']
    next_id = len(existing) + 1
    with open(TABLE, 'w', newline='') as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter='\t', lineterminator='\n')
        writer.writeheader()
        for row in existing:
            writer.writerow(row)
        for path, number, text, old, new, is_control in picked:
            mutated = text.replace(old, new, 1)
            writer.writerow({'id': f'M{next_id:02d}', 'file': path, 'line': number,
                             'kind': 'control' if is_control else 'data',
                             'old': text.strip(), 'new': mutated.strip(),
                             'test': UNITS[unit_of(path)], 'status': 'not run'})
            next_id += 1
    print(f'{len(picked)} rows added to {os.path.relpath(TABLE, ROOT)}')


if __name__ == '__main__':
    main()
