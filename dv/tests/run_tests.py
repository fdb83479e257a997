#!/usr/bin/env python3
"""Build the top-level testbench for one file list and run a test set."""

import argparse
import fcntl
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))

TB_FILES = [
    "dv/tb/tb_pkg.sv",
    "dv/checkers/lg_axi_rd_chk.sv",
    "dv/checkers/lg_axi_wr_chk.sv",
    "dv/checkers/lg_axil_chk.sv",
    "dv/checkers/lg_axis_chk.sv",
    "dv/checkers/lg_fifo_chk.sv",
    "dv/checkers/lg_drop_fifo_chk.sv",
    "dv/checkers/lg_top_inv_chk.sv",
    "dv/checkers/lg_pool_chk.sv",
    "dv/checkers/lg_reduce_chk.sv",
    "dv/checkers/lg_lane_bag_chk.sv",
    "dv/checkers/lg_output_chk.sv",
    "dv/checkers/lg_output_write_chk.sv",
    "dv/checkers/lg_update_chk.sv",
    "dv/checkers/lg_update_row_chk.sv",
    "dv/checkers/lg_track_chk.sv",
    "dv/checkers/lg_output_stream_chk.sv",
    "dv/checkers/lg_cache_chk.sv",
    "dv/checkers/lg_ujob_chk.sv",
    "dv/checkers/lg_track_progress_sva.sv",
    "dv/checkers/lg_fetch_port_progress_sva.sv",
    "dv/checkers/lg_abort_hold.sv",
    "dv/checkers/lg_reduce_abort_sva.sv",
    "dv/checkers/lg_job_ctx_chk.sv",
    "dv/checkers/lg_bind.sv",
    "dv/checkers/lg_track_bind.sv",
    "dv/checkers/lg_job_ctx_bind.sv",
    "dv/checkers/lg_progress_bounds.sv",
    "dv/checkers/lg_cache_bind.sv",
    "dv/tb/tb_axi_rd_mem.sv",
    "dv/tb/tb_axi_wr_mem.sv",
    "dv/tb/tb_axis_sink.sv",
    "dv/tb/tb_host.sv",
    "dv/tb/tb_top.sv",
]

# Coverage builds also count lines, branches and the plan's cover points
COVER_FILES = [
    "dv/checkers/lg_cover_chk.sv",
    "dv/checkers/lg_cover_update_chk.sv",
    "dv/checkers/lg_cover_cache_chk.sv",
    "dv/checkers/lg_cover_bind.sv",
    "dv/checkers/lg_cover_cache_bind.sv",
]
COVER_FLAGS = ["--coverage-line", "--coverage-user"]


def newest(paths):
    stamp = 0
    for path in paths:
        if os.path.isdir(path):
            for folder, _, files in os.walk(path):
                for name in files:
                    stamp = max(stamp, os.path.getmtime(os.path.join(folder, name)))
        elif os.path.exists(path):
            stamp = max(stamp, os.path.getmtime(path))
    return stamp


def waivers(rtl_root, build):
    """Lint waivers of a build: the engine's, the build's own and the testbench's."""
    names = ["syn/lint_waivers.vlt", "syn/lint_waivers_%s.vlt" % build, "syn/lint_waivers_tb.vlt"]
    paths = [os.path.join(rtl_root, n) for n in names]
    return [p for p in paths if os.path.exists(p)]


# C++ optimization of the model. On the default build GCC at -Os (Verilator's
# default) takes about six times the CPU time of -O0, while the quick set runs
# only about 1.8 times slower at -O0, so every build is compiled at -O0.
CXX_OPT = "-O0"


def build(filelist, out, rtl_root, jobs, opt, coverage=False):
    # One build per folder at a time; a second runner waits and reuses it
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        return build_locked(filelist, out, rtl_root, jobs, opt, coverage)


def build_locked(filelist, out, rtl_root, jobs, opt, coverage):
    # The stamp holds the newest source time seen when the last good build
    # began, and the optimization it was compiled with
    binary = os.path.join(out, "obj", "tb")
    stamp = os.path.join(out, "obj", "sources.stamp")
    tb_files = TB_FILES + (COVER_FILES if coverage else [])
    sources = [os.path.join(rtl_root, "rtl"), os.path.join(rtl_root, "syn")] + \
              [os.path.join(ROOT, f) for f in tb_files]
    latest = newest(sources)
    if os.path.exists(binary) and os.path.exists(stamp):
        with open(stamp) as f:
            words = f.read().split()
        if len(words) == 2 and float(words[0]) >= latest and words[1] == opt:
            return binary, True
    os.makedirs(out, exist_ok=True)
    # Each generated file is compiled on its own: GCC takes far longer on a
    # few concatenated files than on the same code in many.
    # -Wall here is also the Verilator half of make lint for this build, so
    # the engine is elaborated once; warnings go to lint.txt and do not stop
    # the build, and lint fails on them instead
    command = ["verilator", "--binary", "--timing", "--timescale", "1ns/1ps", "--assert",
               "--x-assign", "unique", "--x-initial", "unique", "-Wall", "-Wno-fatal",
               "-O2", "-j", str(jobs), "--output-groups", "0", "--top-module", "tb_top",
               "-MAKEFLAGS", "OPT_FAST=" + opt] + \
              (COVER_FLAGS if coverage else []) + \
              waivers(rtl_root, BUILD) + \
              ["-f", filelist] + [os.path.join(ROOT, f) for f in tb_files] + \
              ["-Mdir", os.path.join(out, "obj"), "-o", "tb"]
    with open(os.path.join(out, "build.log"), "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        result = subprocess.run(command, cwd=rtl_root, stdout=log, stderr=subprocess.STDOUT)
    with open(os.path.join(out, "build.log")) as log:
        warnings = [l for l in log.read().splitlines() if l.startswith("%Warning")]
    with open(os.path.join(out, "lint.txt"), "w") as f:
        f.write("".join(l + "\n" for l in warnings))
    if result.returncode == 0:
        with open(stamp, "w") as f:
            f.write("%r %s\n" % (latest, opt))
    return binary, result.returncode == 0


def read_list(path):
    entries = []
    with open(path) as f:
        for text in f:
            words = text.split("#")[0].split()
            if words:
                entries.append(words)
    return entries


BUILD = "default"

# A waiver's "*" stands for one number: a cycle, a tag, a count or a figure
NUMBER = r"-?[0-9A-Fa-f]+(?:\.[0-9]+)?"
SUMMARY = re.compile(r"FAIL \S+: (\d+) of (\d+) checks failed$")


def waiver_pattern(text):
    return re.compile(NUMBER.join(re.escape(part) for part in text.split("*")))


def read_waivers(path, names):
    """Waivers by test label, as (check text, reason), and the lines that are wrong."""
    waivers = {}
    problems = []
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ", 2)]
            where = "%s line %d" % (os.path.basename(path), number)
            if len(fields) != 3 or not all(fields):
                problems.append("%s: expected test | check | reason" % where)
                continue
            label, check, reason = fields
            if label.split(":")[0] not in names:
                problems.append("%s: no test %s in tests.txt" % (where, label))
            elif label in waivers:
                problems.append("%s: a second waiver for %s" % (where, label))
            elif check.startswith("testbench:"):
                problems.append("%s: a testbench failure cannot be waived" % where)
            else:
                waivers[label] = (check, reason)
    return waivers, problems


def unwaived(directory, returncode, check):
    """Why a failed run is more than its waived check, or None if it is only that.

    The run must have ended its script and exited cleanly, and check.py must
    have printed every failure it counted.
    """
    def lines(name):
        path = os.path.join(directory, name)
        if not os.path.exists(path):
            return None
        with open(path, errors="replace") as f:
            return f.read().splitlines()

    if returncode != 0:
        return "simulation exited with code %d" % returncode
    sim = lines("sim.log") or []
    errors = [l for l in sim if "%Error" in l or "ERROR:" in l]
    if errors:
        return "simulation reported " + errors[0].strip()
    dump = lines("dump.txt")
    if dump is None:
        return "no dump.txt"
    if any(l.startswith("X ") and "watchdog" in l for l in dump):
        return "watchdog fired"
    if not any(l.startswith("DONE ") for l in dump):
        return "no DONE line in dump.txt"

    log = lines("check.log") or []
    ends = [n for n, l in enumerate(log) if SUMMARY.match(l)]
    if len(ends) != 1:
        return "check.log has no failure summary"
    count = int(SUMMARY.match(log[ends[0]]).group(1))
    messages = [l[4:] for l in log[ends[0] + 1:] if l.startswith("    ")]
    if any(m.startswith(("at the stop:", "... ")) for m in messages):
        return "the test stopped early or has more failures than printed"
    if len(messages) != count:
        return "check.log lists %d of %d failures" % (len(messages), count)
    pattern = waiver_pattern(check)
    for message in messages:
        if not pattern.fullmatch(message):
            return "other failure: " + message
    return None


def label_of(name, fair):
    return name + ":fair" if fair else name


def run_one(binary, out, name, seed, fair, timeout, coverage=False, waiver=None):
    # A fair run has its own folder, so that it can sit beside the unfair one
    directory = os.path.join(out, "%s_s%d%s" % (name, seed, "_fair" if fair else ""))
    os.makedirs(directory, exist_ok=True)
    for stale in ("dump.txt", "sim.log", "check.log", "coverage.dat"):
        if os.path.exists(os.path.join(directory, stale)):
            os.remove(os.path.join(directory, stale))
    start = time.time()
    gen = subprocess.run([sys.executable, os.path.join(HERE, "gen_case.py"), name, str(seed), directory],
                         capture_output=True, text=True,
                         env=dict(os.environ, LG_BUILD=BUILD))
    if gen.returncode != 0:
        return name, seed, fair, False, "case generation failed:\n" + gen.stdout + gen.stderr, 0, "no case"
    try:
        with open(os.path.join(directory, "sim.log"), "w") as log:
            extra = ["+verilator+coverage+file+" + os.path.join(directory, "coverage.dat")] if coverage else []
            extra += ["+fair"] if fair else []
            sim = subprocess.run([binary, "+case=" + directory, "+verilator+seed+%d" % seed,
                                  "+verilator+rand+reset+2"] + extra,
                                 stdout=log, stderr=subprocess.STDOUT, timeout=timeout, cwd=directory)
    except subprocess.TimeoutExpired:
        return name, seed, fair, False, "simulation exceeded %d s" % timeout, time.time() - start, "time-out"
    check = subprocess.run([sys.executable, os.path.join(HERE, "check.py"), directory],
                           capture_output=True, text=True)
    text = check.stdout + check.stderr
    with open(os.path.join(directory, "check.log"), "w") as log:
        log.write(text)
    with open(os.path.join(directory, "sim.log")) as log:
        lines = log.read().splitlines()
    if fair:
        text += "".join("  %s\n" % l for l in lines if l.startswith("progress:"))
    if check.returncode != 0:
        tail = [l for l in lines if "ERROR" in l or "%Error" in l][:5]
        text += "".join("    sim: %s\n" % l for l in tail)
    why = unwaived(directory, sim.returncode, waiver) if waiver and check.returncode != 0 else None
    return name, seed, fair, check.returncode == 0, text, time.time() - start, why


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("set", nargs="?", default="quick")
    parser.add_argument("--build", default="default")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS") or os.cpu_count() or 2))
    parser.add_argument("--build-only", action="store_true", help="build the testbench and stop")
    parser.add_argument("--lint", action="store_true",
                        help="build, then fail on any Verilator -Wall warning of the build")
    parser.add_argument("--only", default=None, help="test names, separated by commas")
    parser.add_argument("--fair", action="store_true",
                        help="run every selected test with the fair memory models and sink, and the "
                             "progress bounds on")
    parser.add_argument("--timeout", type=int, default=None,
                        help="wall-clock limit of one simulation in seconds (900, or 6000 for the full set)")
    parser.add_argument("--rtl-root", default=ROOT, help="tree that holds rtl/")
    parser.add_argument("--filelist", default=None, help="file list relative to the RTL tree")
    parser.add_argument("--out", default=None, help="build folder")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-point counters in build/cov/BUILD, "
                             "and write coverage.dat beside each test's logs")
    parser.add_argument("--opt", default=None,
                        help="C++ optimization of the model, for example --opt=-O2 (default -O0)")
    args = parser.parse_args()

    global BUILD
    BUILD = args.build
    out = os.path.abspath(args.out or os.path.join(ROOT, "build", "cov" if args.coverage else "verify",
                                                   args.build))
    filelist = args.filelist or os.path.join("rtl", "lg_%s.f" % args.build)
    opt = args.opt or CXX_OPT
    binary, ok = build(filelist, os.path.abspath(out), os.path.abspath(args.rtl_root), args.jobs, opt,
                       args.coverage)
    if args.build_only or args.lint:
        if not ok:
            print("build of %s failed, see %s" % (filelist, os.path.join(out, "build.log")))
            return 1
        if args.lint:
            with open(os.path.join(out, "lint.txt")) as f:
                warnings = f.read().splitlines()
            print("".join(l + "\n" for l in warnings), end="")
            print("Verilator -Wall on %s with its testbench: %d warnings" % (filelist, len(warnings)))
            return 1 if warnings else 0
        return 0
    # A fifth column "fair" runs the line with the fair memory models and sink
    # and the progress bounds on; the builds column must then be given
    listed = read_list(os.path.join(HERE, "tests.txt"))
    tests = [(w[0], int(w[2]), args.fair or (len(w) > 4 and w[4] == "fair"))
             for w in listed
             if args.set in w[1].split(",") and (args.only is None or w[0] in args.only.split(","))
             and (len(w) < 4 or args.build in w[3].split(","))]
    known, problems = read_waivers(os.path.join(HERE, "known_failures.txt"), {w[0] for w in listed})
    if not ok:
        print("build of %s failed, see %s" % (filelist, os.path.join(out, "build.log")))
        print("0 passed, %d failed" % (len(tests) + len(problems)))
        return 1

    passed = 0
    failed = len(problems)
    expected = 0
    for problem in problems:
        print("FAIL  " + problem)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # The measurements of the full set run for up to an hour each
        timeout = args.timeout or (6000 if args.set == "full" else 900)
        # The measurements start first, because they set the end of the run
        tests.sort(key=lambda test: not test[0].startswith("measure_"))
        futures = [pool.submit(run_one, binary, out, n, s, f, timeout, args.coverage,
                               known.get(label_of(n, f), (None,))[0])
                   for n, s, f in tests]
        for future in futures:
            name, seed, fair, good, text, spent, why = future.result()
            name = label_of(name, fair)
            label = "%s seed %d (%.0f s)" % (name, seed, spent)
            if good:
                passed += 1
                print("PASS  " + label)
                for l in text.splitlines():
                    if l.startswith("  ") and "=" in l:
                        print("      " + l.strip())
                if name in known:
                    print("      listed in dv/tests/known_failures.txt, but its check passed")
            elif name in known and why is None:
                expected += 1
                print("KNOWN " + label + ": " + known[name][1])
            else:
                failed += 1
                print("FAIL  " + label)
                if name in known:
                    print("      waiver does not apply: " + why)
                for l in text.splitlines()[:18]:
                    print("      " + l)
    if expected:
        print("%d known failures, listed in dv/tests/known_failures.txt" % expected)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
