#!/usr/bin/env python3
"""Proves the faults that the mutant table marks equivalent to the design.

A row's proof is a file in dv/mutants/eqy, or the make formal tasks that its
status names (dv/formal/run.sh and the task files). Each dv/mutants/eqy/<id>.eqy reads the design as gold and a copy of the row's
file with the fault applied as gate, and the row passes only when eqy ends with
every partition proved. A dv/mutants/eqy/<id>.ys proof instead builds a miter
of the design and the faulty copy, whose module is renamed with a _gate
suffix, and writes it as SMT-LIB to build/mutants-eqy/<id>/miter.smt2. The row
passes only when yosys-smtbmc proves every assertion by induction, base case
and induction step both.
"""
import argparse
import os
import re
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_mutants import ROOT, apply_fault, prove_row, read_table  # noqa: E402

PROOFS = os.path.join(ROOT, 'dv', 'mutants', 'eqy')
WORK = os.path.join(ROOT, 'build', 'mutants-eqy')
KINDS = ('.eqy', '.ys')

# The miter invariants are 1-inductive, so one step of each check is enough
SMTBMC = ['yosys-smtbmc', '-s', 'bitwuzla', '--noprogress', '-t', '1']
SMTBMC_CHECKS = (('base', ['--presat']), ('induction', ['-i']))

def run_logged(command, log, timeout):
    """Runs command from the repository root into log. None when it timed out,
    and then the whole process group is stopped, solver included."""
    with open(log, 'w') as handle:
        process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def rename_gate(path):
    """Renames the copy's module to <module>_gate so the miter can hold both."""
    module = os.path.splitext(os.path.basename(path))[0]
    with open(path) as handle:
        text = handle.read()
    text, count = re.subn(r'(?m)^module %s\b' % re.escape(module), 'module %s_gate' % module, text)
    if count != 1:
        return False
    with open(path, 'w') as handle:
        handle.write(text)
    return True


def prove_smt(row, folder, timeout):
    copy = os.path.join(folder, os.path.basename(row['file']))
    if not rename_gate(copy):
        return 'FAIL (module not found once in the copy)'
    model = os.path.join(folder, 'miter.smt2')
    if os.path.exists(model):
        os.remove(model)
    deadline = time.time() + timeout
    log = os.path.join(folder, 'yosys.log')
    try:
        status = run_logged(['yosys', '-q', '-l', log, '-s', os.path.join(PROOFS, row['id'] + '.ys')],
                            os.path.join(folder, 'yosys.out'), timeout)
    except OSError as error:
        return f'FAIL ({error})'
    if status is None:
        return f'FAIL (not finished in {timeout} s)'
    if status != 0 or not os.path.exists(model):
        return f'FAIL (yosys rc={status}, see {os.path.relpath(log, ROOT)})'

    for name, options in SMTBMC_CHECKS:
        log = os.path.join(folder, name + '.log')
        try:
            status = run_logged(SMTBMC + options + [model], log, max(1, deadline - time.time()))
        except OSError as error:
            return f'FAIL ({error})'
        if status is None:
            return f'FAIL (not finished in {timeout} s)'
        with open(log, errors='replace') as handle:
            passed = any(line.strip().endswith('Status: PASSED') for line in handle)
        if status != 0 or not passed:
            return f'FAIL ({name} rc={status}, see {os.path.relpath(log, ROOT)})'
    return 'PASS'


def prove(row, jobs, timeout, kind):
    folder = os.path.join(WORK, row['id'])
    os.makedirs(folder, exist_ok=True)
    if not apply_fault(row, os.path.join(ROOT, row['file']),
                       os.path.join(folder, os.path.basename(row['file']))):
        return 'FAIL (line not found)'
    if kind == '.ys':
        return prove_smt(row, folder, timeout)
    log = os.path.join(folder, 'eqy.log')
    command = ['eqy', '-f', '-j', str(jobs), '-d', os.path.join(folder, 'work'),
               os.path.join(PROOFS, row['id'] + '.eqy')]
    try:
        status = run_logged(command, log, timeout)
    except OSError as error:
        return f'FAIL ({error})'
    if status is None:
        return f'FAIL (not finished in {timeout} s)'
    with open(log, errors='replace') as handle:
        passed = any('DONE (PASS, rc=0)' in line for line in handle)
    if status != 0 or not passed:
        return f'FAIL (eqy rc={status}, see {os.path.relpath(log, ROOT)})'
    return 'PASS'


def proof_kind(name):
    """The kind of the row's proof file, or None when it has none."""
    kinds = [kind for kind in KINDS if os.path.exists(os.path.join(PROOFS, name + kind))]
    return kinds[0] if len(kinds) == 1 else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--jobs', type=int, default=2)
    parser.add_argument('--timeout', type=int, default=1800, help='wall-clock limit per proof')
    parser.add_argument('--only', default='', help='comma-separated row ids')
    args = parser.parse_args()

    # Every proof file belongs to a row marked equivalent, and has no twin
    rows = {row['id']: row for row in read_table()}
    failed = 0
    stems = [os.path.splitext(name) for name in os.listdir(PROOFS)]
    for stem in sorted({stem for stem, kind in stems if kind in KINDS and re.fullmatch(r'M\d+', stem)}):
        row = rows.get(stem)
        if row is None or not row['status'].startswith('equivalent') or proof_kind(stem) is None:
            print(f'{stem}\tFAIL (proof file of no row marked equivalent, or two proof files)')
            failed += 1

    names = [name for name, row in rows.items() if row['status'].startswith('equivalent')]
    if args.only:
        names = [name for name in names if name in args.only.split(',')]
    if not names:
        print('FAIL: no proof selected')
        return 1
    for name in names:
        start = time.time()
        outcome = prove_row(rows[name], args.jobs, args.timeout)
        failed += not outcome.startswith('PASS')
        print(f'{name}\t{outcome}\t{time.time() - start:.0f} s', flush=True)
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
