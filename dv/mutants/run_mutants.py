#!/usr/bin/env python3
"""Applies each deliberate fault of the mutant table to a copy of the
repository and runs the test named for it. A fault that the test catches is
killed. A copy that does not build is reported and counts as no kill."""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, 'dv', 'mutants', 'mutants.tsv')
WORK = os.path.join(ROOT, 'build', 'mutants')


def suite_commands():
    commands = {}
    with open(os.path.join(ROOT, 'dv', 'suite.txt')) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith('#'):
                name, _, command = [part.strip() for part in line.split('|', 2)]
                commands[name] = command
    return commands


def run(row, commands, timeout):
    copy = os.path.join(WORK, row['id'])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns('build', '.git'))
    path = os.path.join(copy, row['file'])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row['line'])
    if number > len(lines) or lines[number - 1].strip() != row['old']:
        return row['id'], 'line gone'
    lines[number - 1] = lines[number - 1].replace(row['old'], row['new'], 1)
    with open(path, 'w') as handle:
        handle.writelines(lines)
    command = commands.get(row['test'])
    if command is None:
        return row['id'], 'no such test'
    log = os.path.join(WORK, row['id'] + '.log')
    build = subprocess.run('verilator --lint-only -Wno-fatal -Wno-lint -Wno-style '
                           '-f rtl/lg_default.f --top-module lg_top',
                           shell=True, cwd=copy, capture_output=True)
    if build.returncode != 0:
        return row['id'], 'does not build'
    with open(log, 'w') as out:
        try:
            result = subprocess.run(command, shell=True, cwd=copy, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return row['id'], 'timed out'
    return row['id'], 'killed' if result.returncode != 0 else 'survived'


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--timeout', type=int, default=900)
    parser.add_argument('--only', default='', help='comma-separated row ids')
    args = parser.parse_args()

    with open(TABLE) as handle:
        rows = list(csv.DictReader((line for line in handle if not line.startswith('#')), delimiter='\t'))
    if args.only:
        rows = [row for row in rows if row['id'] in args.only.split(',')]
    commands = suite_commands()
    os.makedirs(WORK, exist_ok=True)

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for key, status in pool.map(lambda r: run(r, commands, args.timeout), rows):
            results[key] = status
            print(f'{key} {status}', flush=True)

    killed = sum(1 for s in results.values() if s == 'killed')
    survived = [k for k, s in results.items() if s != 'killed']
    print(f'{killed} killed, {len(survived)} not killed: {" ".join(survived)}')
    print(f'{killed} passed, {len(survived)} failed')
    return 0 if not survived else 1


if __name__ == '__main__':
    sys.exit(main())
