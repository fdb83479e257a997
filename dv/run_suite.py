#!/usr/bin/env python3
"""Runs the test suite listed in dv/suite.txt and prints one closing count.

Every testbench is built first, all builds at once and the top-level ones
started first, so that the runs that follow share the machine's cores. The
parallelism follows the number of cores unless --jobs is given. With
--coverage every testbench is built under build/cov/ with coverage counters,
and each run leaves its coverage data there. An entry without RTL, such as
the reference model's own tests, then runs as it is.
"""
import argparse
import concurrent.futures
import fcntl
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
UNIT = re.compile(r'^make -C (dv/unit/[\w-]+) test$')
TOP = re.compile(r'^bash dv/tests/run.sh (\w+) (\w+)$')


def read_list(path):
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith('#'):
                continue
            parts = [part.strip() for part in line.split('|', 2)]
            if len(parts) != 3 or not all(parts):
                raise SystemExit('dv/suite.txt line %d cannot be read: %s' % (number, line))
            name, sets, command = parts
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


def coverage_command(command):
    """The entry's command in a coverage build, or None for one without RTL."""
    match = UNIT.match(command)
    if match:
        return 'make -C %s test COVERAGE=1 BUILD=%s' % (
            match.group(1), os.path.join(ROOT, 'build', 'cov', 'unit', os.path.basename(match.group(1))))
    match = TOP.match(command)
    if match:
        return 'python3 dv/tests/run_tests.py %s --build %s --coverage --timeout %d' % (
            match.group(1), match.group(2), COVERAGE_TIMEOUT)
    return None


# Coverage counters slow the top-level runs down, so each gets twice the time
COVERAGE_TIMEOUT = 1800


def build_step(command, jobs):
    """The command that builds an entry's testbench, or None."""
    match = re.match(r'^(make -C dv/unit/[\w-]+) test( COVERAGE=1 BUILD=\S+)$', command)
    if match:
        return '%s build%s JOBS=%d' % (match.group(1), match.group(2), jobs)
    match = re.match(r'^python3 dv/tests/run_tests.py \w+ (--build \w+ --coverage)', command)
    if match:
        return 'python3 dv/tests/run_tests.py %s --build-only --jobs %d' % (match.group(1), jobs)
    match = UNIT.match(command)
    if match:
        # A Makefile without a build target builds inside its test run
        probe = subprocess.run(['make', '-n', '-C', match.group(1), 'build'], cwd=ROOT,
                               capture_output=True, text=True)
        if probe.returncode != 0 and 'No rule to make target' in probe.stderr:
            return None
        return 'make -C %s build JOBS=%d' % (match.group(1), jobs)
    match = TOP.match(command)
    if match:
        return 'python3 dv/tests/run_tests.py --build %s --build-only --jobs %d' % (
            match.group(2), jobs)
    return None


def unit_lock_path(unit_folder):
    """The lock file of a unit testbench build, shared with the mutant runner."""
    folder = os.path.join(ROOT, 'build', 'locks')
    os.makedirs(folder, exist_ok=True)
    return os.path.join(folder, os.path.basename(unit_folder) + '.lock')


def unit_lock(command):
    match = re.match(r'^make -C (dv/unit/[\w-]+) build\b', command)
    if not match or 'COVERAGE=1' in command:
        return None
    return unit_lock_path(match.group(1))


def run_command(name, command, log_dir, timeout, jobs):
    log_path = os.path.join(log_dir, name + '.log')
    start = time.time()
    environment = dict(os.environ, JOBS=str(jobs))
    lock_path = unit_lock(command)
    with open(log_path, 'w') as log, open(lock_path or os.devnull, 'w') as lock:
        if lock_path:
            fcntl.flock(lock, fcntl.LOCK_EX)
        try:
            result = subprocess.run(command, shell=True, cwd=ROOT, stdout=log, env=environment,
                                    stderr=subprocess.STDOUT, timeout=timeout)
            status = 'pass' if result.returncode == 0 else 'fail'
        except subprocess.TimeoutExpired:
            status = 'timeout'
    return name, status, time.time() - start, log_path


def tail(path, count=30):
    with open(path) as handle:
        return '\n'.join('    ' + line for line in handle.read().splitlines()[-count:])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--set', default='ci')
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--timeout', type=int, default=3600)
    parser.add_argument('--only', default='')
    parser.add_argument('--coverage', action='store_true',
                        help='build and run under build/cov/ with coverage counters')
    args = parser.parse_args()

    entries = [e for e in read_list(os.path.join(ROOT, 'dv', 'suite.txt'))
               if args.set in e[1]]
    if args.only:
        entries = [e for e in entries if args.only in e[0]]
    known = read_known(os.path.join(ROOT, 'dv', 'known_failures.txt'))
    log_dir = os.path.join(ROOT, 'build', 'cov' if args.coverage else '', 'suite')
    os.makedirs(log_dir, exist_ok=True)
    if args.coverage:
        # Data of an earlier run must not be merged with this one
        for folder, _, files in os.walk(os.path.join(ROOT, 'build', 'cov')):
            for name in files:
                if name == 'coverage.dat' or os.path.basename(folder) == 'coverage':
                    os.remove(os.path.join(folder, name))
        kept = []
        for name, sets, command in entries:
            changed = coverage_command(command)
            if not changed:
                print(f'{name} holds no RTL and runs without coverage')
            kept.append((name, sets, changed or command))
        entries = kept
    if not entries:
        print('no test selected')
        print('0 passed, 1 failed')
        return 1

    # Builds: top-level testbenches first, since they take longest. Each run
    # starts as soon as its own build is done, beside the builds still going.
    per_build = max(1, args.jobs // 2)
    steps = {}
    for name, _, command in entries:
        step = build_step(command, per_build)
        if step:
            steps[name] = step
    order = sorted(set(steps.values()), key=lambda step: 'run_tests' not in step)
    builders = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    built = {step: builders.submit(run_command, 'build_%d' % number, step, log_dir,
                                   args.timeout, per_build)
             for number, step in enumerate(order)}

    def run_entry(entry):
        name, _, command = entry
        if name in steps:
            _, status, seconds, log = built[steps[name]].result()
            if status != 'pass':
                return name, 'no build', seconds, log
        return run_command(name, command, log_dir, args.timeout, args.jobs)

    passed, failed, known_failed, fixed = [], [], [], []
    runs = sorted(entries, key=lambda entry: not (TOP.match(entry[2]) or 'run_tests' in entry[2]))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, status, seconds, log in pool.map(run_entry, runs):
            print(f'{status:8s} {seconds:7.1f}s  {name}', flush=True)
            if status == 'pass':
                (fixed if name in known else passed).append(name)
            elif name in known:
                known_failed.append(name)
            else:
                failed.append(name)
                print(tail(log))

    builders.shutdown()
    for name in known_failed:
        print(f'known failure: {name}: {known[name]}')
    for name in fixed:
        print(f'listed as a known failure but passed: {name}')
    print(f'{len(known_failed)} known failures, listed in dv/known_failures.txt')
    print(f'{len(passed) + len(fixed)} passed, {len(failed)} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
