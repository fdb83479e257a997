#!/usr/bin/env python3
"""Merge the coverage data of a coverage run and check it against the targets."""

import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COV = os.path.join(ROOT, "build", "cov")
BUILDS = ["default", "nocache", "noupdate", "minimal"]
UNITS = ["lg_regs", "lg_queue", "lg_index", "lg_track", "lg_fetch", "lg_cache", "lg_assemble",
         "lg_convert", "lg_reduce", "lg_output", "lg_update", "lg_reconf", "lg_top"]
COVER_CHECKERS = ["dv/checkers/lg_cover_chk.sv", "dv/checkers/lg_cover_update_chk.sv",
                  "dv/checkers/lg_cover_cache_chk.sv"]
EXCLUSIONS = "dv/coverage/exclusions.txt"
KNOWN_MISSES = "dv/coverage/known_misses.txt"
TARGET = 90.0
SUITE_UNIT = re.compile(r"^make -C dv/unit/([\w-]+) test$")
SUITE_TOP = re.compile(r"^bash dv/tests/run.sh (\w+) (\w+)$")


def unit_of(path):
    if path.startswith("rtl/common/"):
        return "common"
    stem = os.path.splitext(os.path.basename(path))[0]
    for unit in UNITS:
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return None


def listed(path):
    with open(os.path.join(ROOT, path)) as handle:
        return [text.split("#")[0].strip() for text in handle if text.split("#")[0].strip()]


def expected_data(suite_set):
    """Data files of every run of the suite set, and what is missing.

    Only the runs that the set makes are merged, so a folder left from an
    older list never counts, and every run of the set must have written data."""
    unit_files, top_files, problems = [], [], []
    for entry in listed("dv/suite.txt"):
        name, sets, command = [part.strip() for part in entry.split("|", 2)]
        if suite_set not in sets.split(","):
            continue
        unit = SUITE_UNIT.match(command)
        top = SUITE_TOP.match(command)
        if unit:
            found = sorted(glob.glob(os.path.join(COV, "unit", unit.group(1), "coverage", "*.dat")))
            empty = [f for f in found if os.path.getsize(f) == 0]
            if empty:
                problems.append("%s: %d runs wrote an empty data file" % (name, len(empty)))
            found = [f for f in found if f not in empty]
            if not found:
                problems.append("%s: no coverage data in %s" % (
                    name, os.path.relpath(os.path.join(COV, "unit", unit.group(1), "coverage"), ROOT)))
            unit_files += found
        elif top:
            test_set, build = top.groups()
            for words in (line.split() for line in listed("dv/tests/tests.txt")):
                if test_set not in words[1].split(",") or (len(words) > 3 and build not in words[3].split(",")):
                    continue
                fair = "_fair" if len(words) > 4 and words[4] == "fair" else ""
                path = os.path.join(COV, build, "%s_s%s%s" % (words[0], words[2], fair), "coverage.dat")
                if not os.path.exists(path) or os.path.getsize(path) == 0:
                    problems.append("%s: %s seed %s left no coverage data" % (name, words[0], words[2]))
                elif path not in top_files:
                    top_files.append(path)
        elif command.startswith("make -C dv/unit/") or "dv/tests/run" in command:
            problems.append("%s: cannot tell where its coverage data goes (%s)" % (name, command))
    return unit_files, top_files, problems


def line_numbers(spec):
    numbers = set()
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-")
            numbers.update(range(int(first), int(last) + 1))
        elif part:
            numbers.add(int(part))
    return numbers


def read_points(path):
    """Every point of a coverage data file as (fields, count)."""
    points = []
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                raise SystemExit("%s line %d cannot be read: %s" % (path, number, text[:120]))
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions():
    excluded = {}
    path = os.path.join(ROOT, EXCLUSIONS)
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(rtl/\S+):(\d+)\s*\|\s*(\S.*)$", text)
            if not match:
                raise SystemExit("%s line %d needs 'rtl/FILE:LINE | reason': %s" % (EXCLUSIONS, number, text))
            excluded[(match.group(1), int(match.group(2)))] = match.group(3)
    return excluded


def rtl_waivers():
    """Lines of the RTL that turn coverage off, and what is wrong with them.

    Each must give its reason on the same line or in a comment just above,
    and coverage must be turned on again further down the same file."""
    found, problems = [], []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.v"), recursive=True)):
        name = os.path.relpath(path, ROOT)
        with open(path) as handle:
            text = handle.read().splitlines()
        open_at = None
        for number, line in enumerate(text, 1):
            if "coverage_off" in line:
                found.append("%s:%d: %s" % (name, number, line.strip()))
                rest = re.sub(r"/\*\s*verilator\s+coverage_off\s*\*/|//\s*verilator\s+coverage_off", "", line)
                above = text[number - 2].strip() if number > 1 else ""
                if not re.search(r"//\s*\w+\s+\w+", rest) and not above.startswith("//"):
                    problems.append("%s:%d turns coverage off without a reason" % (name, number))
                if open_at:
                    problems.append("%s:%d turns coverage off twice" % (name, number))
                open_at = number
            elif "coverage_on" in line:
                open_at = None
        if open_at:
            problems.append("%s:%d turns coverage off to the end of the file" % (name, open_at))
    return found, problems


def known_misses():
    """Cover points listed as not yet hit, with their reasons."""
    known = {}
    with open(os.path.join(ROOT, KNOWN_MISSES)) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                label, _, reason = (part.strip() for part in line.partition("|"))
                if not reason:
                    raise SystemExit("%s: %s has no reason" % (KNOWN_MISSES, label))
                known[label] = reason
    return known


def required_cover_points():
    labels = []
    for name in COVER_CHECKERS:
        with open(os.path.join(ROOT, name)) as handle:
            for text in handle:
                match = re.match(r"^\s*(c_\w+)\s*:", text)
                if match:
                    labels.append((match.group(1), os.path.basename(name)[:-3]))
    return labels


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--target", type=float, default=TARGET)
    parser.add_argument("--set", default="ci", help="suite set whose runs are merged")
    args = parser.parse_args()

    # Data files the suite's runs must have left
    unit_files, top_files, problems = expected_data(args.set)
    files = unit_files + top_files
    if not files:
        print("\n".join(problems) or "the %s set runs no RTL" % args.set)
        return 1

    # Data older than the RTL belongs to another design
    newest = max(os.path.getmtime(p) for p in glob.glob(os.path.join(ROOT, "rtl", "**", "*.v*"), recursive=True))
    stale = [f for f in files if os.path.getmtime(f) < newest]
    if stale:
        problems.append("%d data files are older than the RTL, for example %s" % (
            len(stale), os.path.relpath(stale[0], ROOT)))
    builds = sorted({os.path.basename(os.path.dirname(os.path.dirname(f))) for f in top_files})
    print("Coverage data: %d unit test runs, %d top-level test runs (builds: %s)" % (
        len(unit_files), len(top_files), ", ".join(builds)))

    # Merge with verilator_coverage
    merged = os.path.join(COV, "merged.dat")
    list_file = os.path.join(COV, "inputs.txt")
    with open(list_file, "w") as handle:
        handle.write("".join(f + "\n" for f in files))
    result = subprocess.run(["verilator_coverage", "--write", merged] + files, cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        print(result.stdout + result.stderr)
        print("verilator_coverage could not merge the data")
        return 1

    # Points of the RTL, summed over instances and testbenches
    excluded = read_exclusions()
    lines = {}
    branches = {}
    user = {}
    excluded_points = 0
    used = set()
    outside = set()
    for fields, count in read_points(merged):
        path = fields.get("f", "")
        if os.path.isabs(path):
            path = os.path.relpath(path, ROOT)
        if path.startswith(".."):
            outside.add(fields.get("f", ""))
            continue
        kind = fields.get("t", "")
        if kind == "user":
            key = (fields.get("o", ""), os.path.basename(path))
            user[key] = user.get(key, 0) + count
            continue
        if not path.startswith("rtl/"):
            continue
        numbers = line_numbers(fields.get("S", fields.get("l", "")))
        arm = kind == "branch" or (kind == "line" and fields.get("o") != "block")

        # An excluded line takes the arm that starts on it with all its lines,
        # but only itself out of a block that spans it
        if (path, int(fields.get("l", 0))) in excluded and arm:
            used.add((path, int(fields.get("l", 0))))
            excluded_points += 1
            continue
        dropped = {n for n in numbers if (path, n) in excluded}
        if dropped:
            used.update((path, n) for n in dropped)
            excluded_points += 1
            numbers -= dropped
        if kind == "line":
            for number in numbers:
                lines[(path, number)] = lines.get((path, number), 0) + count
        if arm:
            key = (path, fields.get("l"), fields.get("n"), kind, fields.get("o"))
            branches[key] = branches.get(key, 0) + count
        if kind not in ("line", "branch"):
            problems.append("unexpected point type %s in %s" % (kind, path))

    for path in sorted(outside):
        problems.append("data names %s, outside this tree" % path)

    # Per-unit table
    table = {}
    for (path, _), count in lines.items():
        row = table.setdefault(unit_of(path) or path, [0, 0, 0, 0])
        row[1] += 1
        row[0] += count > 0
    for (path, *_), count in branches.items():
        row = table.setdefault(unit_of(path) or path, [0, 0, 0, 0])
        row[3] += 1
        row[2] += count > 0
    order = [u for u in UNITS + ["common"] if u in table] + sorted(u for u in table if u not in UNITS + ["common"])
    print()
    print("%-12s %8s %8s %7s %9s %9s %7s" % ("Unit", "Lines", "of", "%", "Branches", "of", "%"))
    total = [0, 0, 0, 0]
    for unit in order:
        row = table[unit]
        total = [a + b for a, b in zip(total, row)]
        print("%-12s %8d %8d %6.1f%% %9d %9d %6.1f%%" % (
            unit, row[0], row[1], percent(row[0], row[1]), row[2], row[3], percent(row[2], row[3])))
    for unit in UNITS:
        if unit != "lg_top" and (unit not in table or not table[unit][1] or not table[unit][3]):
            problems.append("%s has no line or no branch points in the data" % unit)
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print("%-12s %8d %8d %6.1f%% %9d %9d %6.1f%%" % (
        "engine", total[0], total[1], line_percent, total[2], total[3], branch_percent))

    # Missed lines and branches, with their source, for reading
    missed = os.path.join(COV, "missed.txt")
    sources = {}
    with open(missed, "w") as handle:
        for path, number in sorted(k for k, c in lines.items() if c == 0):
            if path not in sources:
                with open(os.path.join(ROOT, path)) as src:
                    sources[path] = src.read().splitlines()
            handle.write("line   %s:%d: %s\n" % (path, number, sources[path][number - 1].strip()))
        for path, line, column, kind, comment in sorted(
                (k for k, c in branches.items() if c == 0), key=lambda k: (k[0], int(k[1]), int(k[2]))):
            if path not in sources:
                with open(os.path.join(ROOT, path)) as src:
                    sources[path] = src.read().splitlines()
            handle.write("branch %s:%s:%s %s: %s\n" % (path, line, column, comment,
                                                        sources[path][int(line) - 1].strip()))
    print("Missed lines and branches are listed in %s" % os.path.relpath(missed, ROOT))

    # Exclusions
    waivers, waiver_problems = rtl_waivers()
    problems += waiver_problems
    print("Exclusions: %d in %s (%d points), %d coverage_off comments in the RTL" % (
        len(excluded), EXCLUSIONS, excluded_points, len(waivers)))
    for (path, number), reason in sorted(excluded.items()):
        with open(os.path.join(ROOT, path)) as src:
            text = src.read().splitlines()
        print("  %s:%d  %s" % (path, number, text[number - 1].strip() if number <= len(text) else "(no such line)"))
        print("      %s" % reason)
        if (path, number) not in used:
            problems.append("%s lists %s:%d, which has no coverage point" % (EXCLUSIONS, path, number))
    for text in waivers:
        print("  " + text)

    # Cover points of the plan
    print()
    print("%-40s %-22s %10s" % ("Cover point", "Checker", "Hits"))
    unhit = []
    required = required_cover_points()
    for name in COVER_CHECKERS:
        checker = os.path.basename(name)[:-3]
        if not any(c == checker for _, c in required):
            problems.append("no cover point could be read from %s" % name)
        for label, file_name in sorted(user):
            if file_name == checker + ".sv" and (label, checker) not in required:
                problems.append("cover point %s of %s is in the data but not in the list read from its source" % (
                    label, checker))
    known = known_misses()
    for label in sorted(set(known) - {label for label, _ in required}):
        problems.append("%s lists %s, which is no cover point" % (KNOWN_MISSES, label))
    for label, checker in required:
        key = (label, checker + ".sv")
        if key not in user:
            print("%-40s %-22s %10s" % (label, checker, "no data"))
            unhit.append(label)
            continue
        print("%-40s %-22s %10d" % (label, checker, user[key]))
        if user[key] == 0:
            unhit.append(label)

    # A known miss is reported but does not fail the check
    known_unhit = [label for label in unhit if label in known]
    unhit = [label for label in unhit if label not in known]
    for label in known_unhit:
        print("KNOWN MISS %s: %s" % (label, known[label]))

    print()
    status = 0
    for text in problems:
        print("ERROR " + text)
        status = 1
    if line_percent < args.target:
        print("FAIL lines %.2f %% of the RTL, below %.0f %%" % (line_percent, args.target))
        status = 1
    if branch_percent < args.target:
        print("FAIL branches %.2f %% of the RTL, below %.0f %%" % (branch_percent, args.target))
        status = 1
    if unhit:
        print("FAIL %d cover points not hit: %s" % (len(unhit), ", ".join(unhit)))
        status = 1
    if status == 0 and known_unhit:
        print("PASS lines %.2f %%, branches %.2f %%, every cover point hit but %d known misses" % (
            line_percent, branch_percent, len(known_unhit)))
    elif status == 0:
        print("PASS lines %.2f %%, branches %.2f %%, every cover point hit" % (line_percent, branch_percent))
    return status


if __name__ == "__main__":
    sys.exit(main())
