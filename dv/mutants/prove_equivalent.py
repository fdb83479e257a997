#!/usr/bin/env python3
"""Proves a mutant row equivalent to the unchanged design with eqy.

Each row with a config in dv/mutants/eqy/ gets two copies of rtl/ under
build/mutants/eqy/, the second with the row's fault applied, and eqy compares
them. A row is proved only when eqy ends with PASS. Any other end, a time-out
included, fails the run.
"""
import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, 'dv', 'mutants'))
import run_mutants  # noqa: E402

CONFIGS = os.path.join(ROOT, 'dv', 'mutants', 'eqy')
WORK = os.path.join(ROOT, 'build', 'mutants', 'eqy')

# Lanes are identical copies that share only the valid and advance logic, so
# the proof runs at two lanes to keep the PDR problem small
SMALL_DEFINES = {'LG_LANES': '2', 'LG_LANE_DATA_W': '64'}


def copy_rtl(target):
    shutil.copytree(os.path.join(ROOT, 'rtl'), target)
    path = os.path.join(target, 'lg_defines.vh')
    with open(path) as handle:
        text = handle.read()
    for name, value in SMALL_DEFINES.items():
        text, count = re.subn(r'(?m)^`define %s\s+\S+' % name, '`define %s %s' % (name, value), text)
        if count != 1:
            raise SystemExit('%s not found once in lg_defines.vh' % name)
    with open(path, 'w') as handle:
        handle.write(text)


def prove(row, timeout, jobs):
    work = os.path.join(WORK, row['id'])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    gold = os.path.join(work, 'gold')
    gate = os.path.join(work, 'gate')
    copy_rtl(gold)
    copy_rtl(gate)

    path = os.path.join(gate, os.path.relpath(os.path.join(ROOT, row['file']), os.path.join(ROOT, 'rtl')))
    if not run_mutants.apply_fault(row, path, path):
        return 'line gone'

    with open(os.path.join(CONFIGS, row['id'] + '.eqy')) as handle:
        config = handle.read().replace('{gold}', gold).replace('{gate}', gate)
    with open(os.path.join(work, 'proof.eqy'), 'w') as handle:
        handle.write(config)
    log = os.path.join(work, 'eqy.log')
    with open(log, 'w') as out:
        try:
            status = subprocess.run(['eqy', '-f', 'proof.eqy', '-d', 'run', '-j', str(jobs)],
                                    cwd=work, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return 'timed out'
    with open(log) as handle:
        passed = 'DONE (PASS' in handle.read()
    return 'proved' if status == 0 and passed else 'not proved'


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--jobs', type=int, default=2)
    parser.add_argument('--timeout', type=int, default=3600, help='wall-clock limit per row')
    parser.add_argument('--only', default='', help='comma-separated row ids')
    args = parser.parse_args()

    # Rows already marked equivalent have their proofs run by run_eqy.py
    rows = [row for row in run_mutants.read_table()
            if os.path.exists(os.path.join(CONFIGS, row['id'] + '.eqy'))
            and row['status'].startswith('survived')]
    if args.only:
        rows = [row for row in rows if row['id'] in args.only.split(',')]
    if not rows:
        print('no proof selected')
        return 1
    failed = 0
    for row in rows:
        result = prove(row, args.timeout, args.jobs)
        print('%s %-10s %s' % (row['id'], result, row['file']), flush=True)
        failed += result != 'proved'
    print('%d proved, %d failed' % (len(rows) - failed, failed))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
