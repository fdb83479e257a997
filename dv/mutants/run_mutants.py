#!/usr/bin/env python3
"""Applies each deliberate fault of the mutant table to a copy of the
repository and runs the test named for it, or the proof of a row marked
equivalent.

A fault is killed when its test fails, an assertion or the testbench's cycle
watchdog included. A copy that does not build, a run that passes its
wall-clock limit and a simulation that crashes are no kill. Each copy starts
from a build of the unchanged testbench, so only the C++ that the fault
touches is compiled again, and its test stops at the first failure. A row
whose test is top:<build>:<case> runs one case of the top-level tests.
"""
import argparse
import concurrent.futures
import csv
import fcntl
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from run_suite import unit_lock_path  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, 'dv', 'mutants', 'mutants.tsv')
WORK = os.path.join(ROOT, 'build', 'mutants')
UNIT_COMMAND = re.compile(r'^make -C (dv/unit/[\w-]+) test$')
TOP_TEST = re.compile(r'^top:(\w+):(\w+)$')
# A top-level row said to be killed by the pool checker counts only when the
# end-of-test check reports the leak
POOL_FAULT = 'pool not idle at the end'
WAIVED_LIMIT = 2
FAIL_LINE = re.compile(r'^\s*FAIL\b|^%Error|^%Fatal')
# A test binary that dies on a signal is reported by make when it ran the
# binary itself, by bash when the binary ran inside a loop of the recipe, and
# as a status of 128 or more when the recipe passed the status on
SIGNAL_NAMES = r'(Segmentation fault|Aborted|Bus error|Illegal instruction|Floating point exception|Killed)'
CRASH_LINE = re.compile(r'Segmentation fault|core dumped'
                        r'|^make(\[\d+\])?: \*\*\* .*(Error (1[3-9]\d|12[89]|2\d\d)\b|\] %s)'
                        r'|^(/bin/)?bash: line \d+: +\d+ %s' % (SIGNAL_NAMES, SIGNAL_NAMES))
COPIED = ('Makefile', 'rtl', 'dv', 'syn', 'sw')


def read_table():
    with open(TABLE) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith('#')),
                                   delimiter='\t'))


def suite_entries():
    entries = {}
    with open(os.path.join(ROOT, 'dv', 'suite.txt')) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith('#'):
                name, sets, command = [part.strip() for part in line.split('|', 2)]
                entries[name] = (sets.split(','), command)
    return entries


def unit_folder(entries, test):
    if test not in entries:
        return None
    match = UNIT_COMMAND.match(entries[test][1])
    return match.group(1) if match else None


def make(folder, target, build, cwd, log, jobs, timeout=None, environment=None):
    command = ['make', '-C', folder, target, 'BUILD=' + build, 'JOBS=%d' % jobs]
    with open(log, 'a') as out:
        out.write('$ %s\n' % ' '.join(command))
        out.flush()
        return subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                              timeout=timeout, env=environment).returncode


def run_test(folder, build, cwd, log, jobs, timeout):
    """Runs the unit test and stops it at its first failing line.

    The recipe runs under bash, because dash says nothing when a binary in a
    loop dies on a signal, and the loop then prints an ordinary FAIL line. A
    crash reported before the first failing line is therefore no kill."""
    command = ['make', '-C', folder, 'test', 'BUILD=' + build, 'JOBS=%d' % jobs,
               'SHELL=/bin/bash']
    with open(log, 'a') as out:
        out.write('$ %s\n' % ' '.join(command))
        out.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, start_new_session=True)

        # A test that hangs without output is stopped at the deadline as well
        expired = threading.Event()

        def stop():
            expired.set()
            if process.poll() is None:
                os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, stop)
        timer.start()
        failed = False
        crashed = False
        try:
            for line in process.stdout:
                out.write(line)
                if CRASH_LINE.search(line):
                    crashed = True
                    break
                if FAIL_LINE.search(line):
                    failed = True
                    break
        finally:
            timer.cancel()
            if process.poll() is None:
                os.killpg(process.pid, signal.SIGKILL)
            process.wait()
    if crashed:
        return 'crashed'
    if failed:
        return 'killed'
    if expired.is_set():
        return 'timed out'
    return 'killed' if process.returncode != 0 else 'survived'


def locate(lines, row):
    """The row's line number, or the one line that still holds its text."""
    number = int(row['line'])
    if number <= len(lines) and lines[number - 1].strip() == row['old']:
        return number
    hits = [i + 1 for i, text in enumerate(lines) if text.strip() == row['old']]
    return hits[0] if len(hits) == 1 else None


def apply_fault(row, source, target):
    """Writes the source file with the row's fault applied to target (which
    may be the source itself). False when the row's line is gone."""
    with open(source) as handle:
        lines = handle.readlines()
    number = locate(lines, row)
    if number is None:
        return False
    lines[number - 1] = lines[number - 1].replace(row['old'], row['new'], 1)
    with open(target, 'w') as handle:
        handle.writelines(lines)
    return True


def default_build(folder):
    """The build folder the unit's Makefile uses when none is given."""
    result = subprocess.run(['make', '-s', '-C', folder, '--no-print-directory',
                             '--eval', 'lg-build-folder: ; @echo $(BUILD)', 'lg-build-folder'],
                            cwd=ROOT, capture_output=True, text=True)
    lines = result.stdout.split()
    return lines[-1] if result.returncode == 0 and lines else None


def prepare_base(folder, jobs, timeout):
    """The unchanged unit testbench in its usual folder, built if need be.

    The unit's Makefile must have a build target, so that a copy that does
    not build is told apart from a test that fails."""
    build = default_build(folder)
    if build is None:
        return None
    probe = subprocess.run(['make', '-n', '-C', folder, 'build'], cwd=ROOT,
                           capture_output=True, text=True)
    if probe.returncode != 0:
        print('%s has no build target' % folder)
        return None
    log = os.path.join(WORK, 'base_' + os.path.basename(folder) + '.log')
    open(log, 'w').close()

    # The suite runner may be building the same folder at the same time
    start = time.time()
    with open(unit_lock_path(folder), 'w') as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        status = make(folder, 'build', build, ROOT, log, jobs, timeout)
    print('%s unchanged build %s, %.0f s' % (folder, 'done' if status == 0 else 'failed',
                                             time.time() - start), flush=True)
    return build if status == 0 else None


def copy_tree(row):
    """A fresh copy of the repository for the row, and an empty log."""
    copy = os.path.join(WORK, row['id'])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for name in COPIED:
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(copy, name))
        elif os.path.exists(source):
            shutil.copy2(source, os.path.join(copy, name))
    open(os.path.join(WORK, row['id'] + '.log'), 'w').close()
    return copy


# Wall-clock limit of a unit test on reused objects, in seconds. A unit test
# of an unchanged build ends in a few minutes, so a longer run is taken for a
# bad link and built again.
REUSED_TIMEOUT = 600


def run_row(row, folder, base, jobs, timeout):
    copy = copy_tree(row)
    log = os.path.join(WORK, row['id'] + '.log')

    path = os.path.join(copy, row['file'])
    if not apply_fault(row, path, path):
        return 'line gone'

    # Vectors and scenarios come from the unchanged build; Verilator's output
    # is made anew and each object whose sources did not change is reused
    build = os.path.join(copy, 'build', 'unit')
    shutil.copytree(base, build, ignore=lambda folder, names: [
        n for n in names if n.startswith('obj') and os.path.isdir(os.path.join(folder, n))])
    environment = dict(os.environ, LG_REUSE_BASE=base, LG_REUSE_COPY=build,
                       LG_REUSE_ROOTS=copy + os.pathsep + ROOT,
                       OBJCACHE='python3 ' + os.path.join(ROOT, 'dv', 'mutants', 'reuse_object.py'))
    try:
        if make(folder, 'build', build, copy, log, jobs, timeout, environment) != 0:
            return 'does not build'
    except subprocess.TimeoutExpired:
        return 'timed out'
    status = run_test(folder, build, copy, log, jobs, min(timeout, REUSED_TIMEOUT))
    if status not in ('crashed', 'timed out'):
        return status

    # A binary linked from reused objects can crash before the first test or
    # run on without end (both seen in the queue testbench), so either is
    # built again from scratch and only that result counts. A second crash
    # or time-out is still no kill. The linked
    # binary goes as well, or make finds it up to date and links nothing.
    shutil.rmtree(build)
    os.makedirs(build)
    try:
        if make(folder, 'build', build, copy, log, jobs, timeout) != 0:
            return 'does not build'
    except subprocess.TimeoutExpired:
        return 'timed out'
    return run_test(folder, build, copy, log, jobs, timeout)


def top_set(case, build):
    """A test set of dv/tests/tests.txt that holds the case in this build."""
    with open(os.path.join(ROOT, 'dv', 'tests', 'tests.txt')) as handle:
        for line in handle:
            words = line.split('#')[0].split()
            if words and words[0] == case and (len(words) < 4 or build in words[3].split(',')):
                return words[1].split(',')[0]
    return None


def top_command(build, case, out, jobs, timeout, build_only):
    command = ['python3', os.path.join('dv', 'tests', 'run_tests.py'), top_set(case, build),
               '--build', build, '--out', out, '--jobs', str(jobs), '--timeout', str(timeout)]
    return command + (['--build-only'] if build_only else ['--only', case])


def prepare_top_base(build, case, jobs, timeout):
    """The unchanged top-level testbench in its usual folder, built if need be.
    The test step builds the same folder, and the two share its lock."""
    out = os.path.join(ROOT, 'build', 'verify', build)
    log = os.path.join(WORK, 'base_top_' + build + '.log')
    start = time.time()
    with open(log, 'w') as handle:
        try:
            status = subprocess.run(top_command(build, case, out, jobs, timeout, True), cwd=ROOT,
                                    stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            status = None
    print('top-level %s unchanged build %s, %.0f s' % (build, 'done' if status == 0 else 'failed',
                                                      time.time() - start), flush=True)
    return out if status == 0 else None


def run_top_row(row, build, case, base, jobs, timeout):
    copy = copy_tree(row)
    log = os.path.join(WORK, row['id'] + '.log')
    path = os.path.join(copy, row['file'])
    if not apply_fault(row, path, path):
        return 'line gone'

    out = os.path.join(copy, 'build', 'top')
    environment = dict(os.environ, LG_REUSE_BASE=base, LG_REUSE_COPY=out,
                       LG_REUSE_ROOTS=copy + os.pathsep + ROOT,
                       OBJCACHE='python3 ' + os.path.join(ROOT, 'dv', 'mutants', 'reuse_object.py'))
    for build_only in (True, False):
        command = top_command(build, case, out, jobs, timeout, build_only)
        with open(log, 'a') as handle:
            handle.write('$ %s\n' % ' '.join(command))
            handle.flush()
            try:
                result = subprocess.run(command, cwd=copy, stdout=subprocess.PIPE,
                                        stderr=subprocess.STDOUT, text=True,
                                        timeout=timeout + 600, env=environment)
            except subprocess.TimeoutExpired:
                return 'timed out'
            handle.write(result.stdout)
        if build_only and result.returncode != 0:
            return 'does not build'

    # The case's own wall-clock limit is no kill, and a row that names the
    # pool checker must fail on that check
    text = result.stdout
    if 'simulation exceeded' in text:
        return 'timed out'
    if re.search(r'^PASS ', text, re.M):
        return 'survived'
    if not re.search(r'^FAIL ', text, re.M):
        return 'no result'
    if 'lg_pool_chk' in row['status'] and POOL_FAULT not in text:
        return 'killed by another check'
    return 'killed'


FORMAL_TASKS = re.compile(r'dv/formal/run\.sh((?: lg_\w+)+)')


def prove_row(row, jobs, timeout):
    """Runs the proof of a row marked equivalent: its file in dv/mutants/eqy,
    or the make formal tasks that its status names."""
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    from run_eqy import proof_kind, prove  # pylint: disable=import-outside-toplevel
    kind = proof_kind(row['id'])
    formal = FORMAL_TASKS.search(row['status'])
    if kind and formal:
        return 'FAIL (two proofs)'
    if kind:
        return prove(row, jobs, timeout, kind)
    if not formal:
        return 'FAIL (no proof)'

    # Every named task must pass, none skipped
    names = formal.group(1).split()
    folder = os.path.join(ROOT, 'build', 'mutants-eqy', row['id'], 'formal')
    environment = dict(os.environ, FORMAL_BUILD=folder, FORMAL_JOBS=str(max(1, jobs)),
                       FORMAL_TIMEOUT=str(timeout))
    try:
        result = subprocess.run(['bash', os.path.join('dv', 'formal', 'run.sh')] + names, cwd=ROOT,
                                capture_output=True, text=True, env=environment,
                                timeout=timeout + 60)
    except subprocess.TimeoutExpired:
        return f'FAIL (not finished in {timeout} s)'
    lines = result.stdout.splitlines()
    passed = {tuple(line.split()[1:3]) for line in lines if line.startswith('PASS ')}
    missing = [name for name in names if (name, 'prove') not in passed]
    if result.returncode != 0 or missing or any(line.startswith(('FAIL', 'SKIP')) for line in lines):
        return 'FAIL (make formal tasks %s: rc=%d, see %s)' % (
            ' '.join(names), result.returncode, os.path.relpath(folder, ROOT))
    return 'PASS'


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--timeout', type=int, default=900, help='wall-clock limit per step')
    parser.add_argument('--only', default='', help='comma-separated row ids')
    parser.add_argument('--check', action='store_true',
                        help='fail unless every row ends as the table records')
    parser.add_argument('--keep', action='store_true',
                        help="keep each row's build folder, which is removed once the row ends")
    args = parser.parse_args()

    rows = read_table()
    entries = suite_entries()
    if args.only:
        rows = [row for row in rows if row['id'] in args.only.split(',')]
    waived = [row for row in rows if row['status'].startswith('waived')]
    proved = [row for row in rows if row['status'].startswith('equivalent')]
    simulated = [row for row in rows if row not in waived and row not in proved]
    os.makedirs(WORK, exist_ok=True)

    # One unchanged build per testbench, all in parallel. Builds use half the
    # cores each, as in dv/run_suite.py, so that Verilator groups its output
    # the same way and unchanged objects match.
    per_build = max(1, args.jobs // 2)
    folders = {}
    tops = {}
    for row in simulated:
        top = TOP_TEST.match(row['test'])
        if top:
            tops.setdefault(top.group(1), top.group(2))
        else:
            folders[row['test']] = unit_folder(entries, row['test'])
    wanted = sorted({f for f in folders.values() if f})

    def proof(row):
        start = time.time()
        outcome = prove_row(row, 1, args.timeout)
        status = 'equivalent' if outcome == 'PASS' else 'not proved: ' + outcome
        return row, status, time.time() - start

    def one(row, bases):
        # The whole table's builds take about 8 GB, so each copy's build
        # folder goes once its row has ended and only the copy's sources
        # and the row's log stay
        try:
            return run_one(row, bases)
        finally:
            if not args.keep:
                shutil.rmtree(os.path.join(WORK, row['id'], 'build'), ignore_errors=True)

    def run_one(row, bases):
        start = time.time()
        top = TOP_TEST.match(row['test'])
        if top:
            build, case = top.groups()
            if top_set(case, build) is None:
                return row, 'no top-level case %s in build %s' % (case, build), 0.0
            base = bases.get(('top', build))
            if base is None:
                return row, 'unchanged build failed', 0.0
            status = run_top_row(row, build, case, base, per_build, args.timeout)
            return row, status, time.time() - start
        folder = folders[row['test']]
        if folder is None:
            return row, 'no unit test named %s' % row['test'], 0.0
        if bases.get(folder) is None:
            return row, 'unchanged build failed', 0.0
        status = run_row(row, folder, bases[folder], per_build, args.timeout)
        return row, status, time.time() - start

    def report(row, status, seconds):
        results.append((row, status))
        print('%s %-9s %s (%s) %.0f s' % (row['id'], status, row['file'],
                                           'proof' if row in proved else row['test'], seconds),
              flush=True)

    # The proofs start at once on half the cores, beside the unchanged
    # builds, since the longest of them can set the end of the run
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=per_build) as proof_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        proofs = [proof_pool.submit(proof, row) for row in proved]
        base_jobs = {pool.submit(prepare_base, f, per_build, args.timeout): f for f in wanted}
        base_jobs.update({pool.submit(prepare_top_base, b, c, per_build, args.timeout): ('top', b)
                          for b, c in tops.items() if top_set(c, b)})

        # A row starts as soon as the build it needs is there
        def key_of(row):
            top = TOP_TEST.match(row['test'])
            return ('top', top.group(1)) if top else folders[row['test']]

        bases = {}
        runs = {}
        for row in simulated:
            if key_of(row) not in base_jobs.values():
                runs[row['id']] = pool.submit(one, row, bases)
        for future in concurrent.futures.as_completed(base_jobs):
            bases[base_jobs[future]] = future.result()
            for row in simulated:
                if key_of(row) == base_jobs[future]:
                    runs[row['id']] = pool.submit(one, row, dict(bases))
        for future in proofs + [runs[row['id']] for row in simulated]:
            report(*future.result())

    for row in waived:
        print('%s %s' % (row['id'], row['status']))
    killed = [row for row, status in results if status == 'killed']
    equivalent = [row for row, status in results if status == 'equivalent']
    missed = [row for row, status in results if status not in ('killed', 'equivalent')]
    print('%d killed, %d proved equivalent, %d waived, %d not killed%s'
          % (len(killed), len(equivalent), len(waived), len(missed),
             ': ' + ' '.join(row['id'] for row in missed) if missed else ''))
    if not rows:
        print('no mutant selected')
        return 1
    if not args.check:
        return 1 if missed else 0

    # Each row must end as the table records it
    wrong = 0
    for row, status in results:
        recorded = row['status'].split(':')[0]
        if status != recorded:
            wrong += 1
            print('%s recorded as %s, ran as %s' % (row['id'], recorded, status))
    if len(waived) > WAIVED_LIMIT:
        wrong += 1
        print('%d rows waived, at most %d may be' % (len(waived), WAIVED_LIMIT))
    print('%d rows as recorded, %d not' % (len(results) + len(waived) - wrong, wrong))
    return 1 if wrong else 0


if __name__ == '__main__':
    sys.exit(main())
