#!/usr/bin/env python3
"""Proves a surviving fault of the mutant table equivalent to the design with
eqy. Each dv/mutants/eqy/<id>.eqy reads the design as gold and a copy of the
row's file with the fault applied as gate. A row passes only when eqy ends
with every partition proved."""
import argparse
import os
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_mutants import ROOT, apply_fault, read_table  # noqa: E402

PROOFS = os.path.join(ROOT, 'dv', 'mutants', 'eqy')
WORK = os.path.join(ROOT, 'build', 'mutants-eqy')


def prove(row, jobs, timeout):
    folder = os.path.join(WORK, row['id'])
    os.makedirs(folder, exist_ok=True)
    if not apply_fault(row, os.path.join(ROOT, row['file']),
                       os.path.join(folder, os.path.basename(row['file']))):
        return 'FAIL (line not found)'
    log = os.path.join(folder, 'eqy.log')
    command = ['eqy', '-f', '-j', str(jobs), '-d', os.path.join(folder, 'work'),
               os.path.join(PROOFS, row['id'] + '.eqy')]
    try:
        with open(log, 'w') as handle:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
    except subprocess.TimeoutExpired:
        return f'FAIL (not finished in {timeout} s)'
    except OSError as error:
        return f'FAIL ({error})'
    with open(log, errors='replace') as handle:
        passed = any('DONE (PASS, rc=0)' in line for line in handle)
    if result.returncode != 0 or not passed:
        return f'FAIL (eqy rc={result.returncode}, see {os.path.relpath(log, ROOT)})'
    return 'PASS'


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--jobs', type=int, default=2)
    parser.add_argument('--timeout', type=int, default=1800, help='wall-clock limit per proof')
    parser.add_argument('--only', default='', help='comma-separated row ids')
    args = parser.parse_args()

    rows = {row['id']: row for row in read_table()}
    names = sorted(name[:-4] for name in os.listdir(PROOFS) if name.endswith('.eqy'))
    if args.only:
        names = [name for name in names if name in args.only.split(',')]
    if not names:
        print('FAIL: no proof selected')
        return 1

    # A row that still survives has only a proof attempt, run by
    # prove_equivalent.py, and is named here without being counted
    attempts = [name for name in names if name in rows and rows[name]['status'].startswith('survived')]
    for name in attempts:
        print(f'{name}\tnot run here: the row survives, make mutants-prove runs its attempt', flush=True)
    names = [name for name in names if name not in attempts]
    if not names:
        print('FAIL: no proof selected')
        return 1

    failed = 0
    for name in names:
        row = rows.get(name)
        if row is None:
            outcome = 'FAIL (no such row)'
        elif not row['status'].startswith('equivalent'):
            outcome = 'FAIL (row is not marked equivalent)'
        else:
            outcome = prove(row, args.jobs, args.timeout)
        failed += not outcome.startswith('PASS')
        print(f'{name}\t{outcome}', flush=True)
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
