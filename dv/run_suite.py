#!/usr/bin/env python3
"""Runs the test suite listed in dv/suite.txt and prints one closing count."""
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith('#'):
                continue
            name, sets, command = [part.strip() for part in line.split('|', 2)]
            entries.append((name, sets.split(','), command))
    return entries


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith('#'):
                    name, reason = [part.strip() for part in line.split('|', 1)]
                    known[name] = reason
    return known


def run_one(entry, log_dir, timeout):
    name, _, command = entry
    log_path = os.path.join(log_dir, name + '.log')
    start = time.time()
    with open(log_path, 'w') as log:
        try:
            result = subprocess.run(command, shell=True, cwd=ROOT, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout)
            status = 'pass' if result.returncode == 0 else 'fail'
        except subprocess.TimeoutExpired:
            status = 'timeout'
    return name, status, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--set', default='ci')
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--timeout', type=int, default=3600)
    parser.add_argument('--only', default='')
    args = parser.parse_args()

    entries = [e for e in read_list(os.path.join(ROOT, 'dv', 'suite.txt'))
               if args.set in e[1]]
    if args.only:
        entries = [e for e in entries if args.only in e[0]]
    known = read_known(os.path.join(ROOT, 'dv', 'known_failures.txt'))
    log_dir = os.path.join(ROOT, 'build', 'suite')
    os.makedirs(log_dir, exist_ok=True)

    passed, failed, known_failed, fixed = [], [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, status, seconds, log in pool.map(
                lambda e: run_one(e, log_dir, args.timeout), entries):
            print(f'{status:8s} {seconds:7.1f}s  {name}', flush=True)
            if status == 'pass':
                (fixed if name in known else passed).append(name)
            elif name in known:
                known_failed.append(name)
            else:
                failed.append(name)
                with open(log) as handle:
                    tail = handle.read().splitlines()[-30:]
                print('\n'.join('    ' + line for line in tail))

    for name in known_failed:
        print(f'known failure: {name}: {known[name]}')
    for name in fixed:
        print(f'listed as a known failure but passed: {name}')
    if not entries:
        print('no test selected')
        return 1
    print(f'{len(known_failed)} known failures, listed in dv/known_failures.txt')
    print(f'{len(passed) + len(fixed)} passed, {len(failed)} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
