#!/usr/bin/env python3
# =============================================================================
# coverage.py: line and branch coverage of the RTL
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import judge, parse_known_issues, parse_test_lists, select  # noqa: E402

BUILD_OPTIONS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
                 "-Wno-fatal", "--timescale", "1ns/1ps", "--x-initial", "unique"]
RANDOM_RESET = "+verilator+rand+reset+2"

# Words of a tests.list line that change the model rather than the run
BUILD_WORD = re.compile(r"^(-G|-D|\+define\+|-pvalue\+)")

RTL_PREFIX = "rtl/"
SUMMARY_SECTIONS = ["Tests", "Exclusions", "Units", "Files", "Uncovered points"]

# Simulations still running, killed on an interrupt
RUNNING = set()
RUNNING_LOCK = threading.Lock()


# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

class Build:
    def __init__(self, file_list, top, build, words):
        self.file_list = file_list
        self.top = top
        self.build = build
        self.words = words
        stem = os.path.splitext(os.path.basename(file_list))[0]
        suffix = "".join("_" + re.sub(r"[^A-Za-z0-9]+", "", word) for word in words)
        self.name = f"{stem}_{top}_{build}{suffix}"
        self.ok = False
        self.reason = ""
        self.seconds = 0.0


def split_words(test):
    build_words = []
    run_words = []
    random_init = False
    for word in test.extra:
        if word.startswith("random-init="):
            random_init = True
        elif BUILD_WORD.match(word):
            build_words.append(word)
        else:
            run_words.append(word)
    return build_words, run_words, random_init


def up_to_date(directory, command_text, root):
    """True when the model was built by this command from sources not changed since."""
    program = os.path.join(directory, "sim")
    stamp = os.path.join(directory, "command.txt")
    if not (os.access(program, os.X_OK) and os.path.isfile(stamp)):
        return False
    with open(stamp, encoding="utf-8") as handle:
        if handle.read() != command_text:
            return False
    depends = [name for name in os.listdir(directory) if name.endswith("__ver.d")]
    if len(depends) != 1:
        return False

    # The stamp carries the start time of the build, so that a source saved
    # while the model was compiling still counts as newer
    built = os.path.getmtime(stamp)
    with open(os.path.join(directory, depends[0]), encoding="utf-8") as handle:
        words = handle.read().replace("\\\n", " ").split()
    sources = words[words.index(":") + 1:] if ":" in words else []
    for source in sources:
        path = os.path.join(root, source)
        if not os.path.isfile(path) or os.path.getmtime(path) > built:
            return False
    return bool(sources)


def build_command(build, verilator, small_define, work_dir):
    directory = os.path.join(work_dir, "obj", build.name)
    command = [verilator] + BUILD_OPTIONS
    if build.build == "small":
        command += shlex.split(small_define)
    command += ["-f", build.file_list, "--top-module", build.top] + build.words
    command += ["-Mdir", directory, "-o", "sim", "-j", "1"]
    return directory, command, " ".join(shlex.quote(word) for word in command) + "\n"


def run_build(build, verilator, small_define, root, work_dir):
    directory, command, command_text = build_command(build, verilator, small_define, work_dir)
    log_path = os.path.join(work_dir, "logs", f"build_{build.name}.log")
    if up_to_date(directory, command_text, root):
        build.ok = True
        build.reason = "up to date"
        return build

    shutil.rmtree(directory, ignore_errors=True)
    os.makedirs(directory)
    started = time.time()
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("# " + command_text)
        log.flush()
        status = subprocess.call(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                 stdin=subprocess.DEVNULL)
    build.seconds = time.monotonic() - start
    if status != 0 or not os.access(os.path.join(directory, "sim"), os.X_OK):
        build.reason = f"build failed with status {status}, see {os.path.relpath(log_path, root)}"
        return build
    stamp = os.path.join(directory, "command.txt")
    with open(stamp, "w", encoding="utf-8") as handle:
        handle.write(command_text)
    os.utime(stamp, (started, started))
    build.ok = True
    return build


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

class Run:
    def __init__(self, test, build, run_words, random_init):
        self.test = test
        self.build = build
        self.run_words = run_words
        self.random_init = random_init
        self.passed = False
        self.reason = ""
        self.seconds = 0.0
        self.data = ""


def run_test(run, root, work_dir, timeout, stop_event):
    test = run.test
    data_path = os.path.join(work_dir, "data", f"{test.name}.dat")
    if os.path.exists(data_path):
        os.remove(data_path)
    log_path = os.path.join(work_dir, "logs", f"{test.name}.log")
    if not run.build.ok:
        run.reason = f"not run, {run.build.reason}"
        return run
    if stop_event.is_set():
        run.reason = "not run, interrupted"
        return run

    command = [os.path.join(work_dir, "obj", run.build.name, "sim"),
               f"+verilator+seed+{test.seed}",
               f"+verilator+coverage+file+{data_path}"]
    if run.random_init:
        command.append(RANDOM_RESET)
    command += run.run_words

    start = time.monotonic()
    timed_out = False
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        with RUNNING_LOCK:
            RUNNING.add(process)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            timed_out = True
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
        finally:
            with RUNNING_LOCK:
                RUNNING.discard(process)
    run.seconds = time.monotonic() - start

    where = os.path.relpath(log_path, root)
    if timed_out:
        run.reason = f"time-out after {timeout:.0f} s, see {where}"
        return run
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read().split("\n", 1)[-1]
    passed, reason = judge(process.returncode, text)
    if not passed:
        run.reason = f"{reason}, see {where}"
        return run
    if not os.path.isfile(data_path) or os.path.getsize(data_path) == 0:
        run.reason = f"passed but wrote no coverage data, see {where}"
        return run
    run.passed = True
    run.data = data_path
    return run


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------

def parse_point(line):
    """Returns the fields and count of one C line of a coverage file."""
    match = re.match(r"^C '(.*)' (\d+)\s*$", line)
    if not match:
        return None
    fields = {}
    for item in match.group(1).split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields, int(match.group(2))


def read_points(path):
    points = []
    problems = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, start=1):
            if line.startswith("#") or not line.strip():
                continue
            parsed = parse_point(line)
            if parsed is None:
                problems.append(f"{path}:{number}: unparsed line")
                continue
            points.append(parsed)
    return points, problems


def simulation_only_lines(path):
    """Lines under `ifndef SYNTHESIS and lines that use the assertion macros."""
    lines = set()
    depth = 0
    inside = False
    with open(path, encoding="utf-8", errors="replace") as handle:
        text = handle.read().splitlines()
    for number, line in enumerate(text, start=1):
        stripped = line.strip()
        if inside:
            if re.match(r"`if(n)?def\b", stripped):
                depth += 1
            elif stripped.startswith("`endif") and depth:
                depth -= 1
            elif (stripped.startswith("`endif") or stripped.startswith("`else")) and not depth:
                inside = False
                continue
            lines.add(number)
        elif re.match(r"`ifndef\s+SYNTHESIS\b", stripped):
            inside = True
            depth = 0
        elif re.match(r"`SL_(ASSERT|COVER)", stripped):
            # A macro call may run over several lines up to its closing parenthesis
            lines.add(number)
            balance = line.count("(") - line.count(")")
            follow = number
            while balance > 0 and follow < len(text):
                follow += 1
                lines.add(follow)
                balance += text[follow - 1].count("(") - text[follow - 1].count(")")
    return lines


def line_ranges(spec, first):
    numbers = set()
    for part in (spec or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            numbers.update(range(int(low), int(high) + 1))
        elif part:
            numbers.add(int(part))
    return numbers


class FileCover:
    def __init__(self):
        self.lines = {}
        self.branches = {}
        self.user = {}
        self.excluded_lines = set()
        self.excluded_branches = set()


def tally(points, root):
    """Folds every instance of a point into one, keyed by its place in the source."""
    files = {}
    simulation_only = {}
    for fields, count in points:
        path = fields.get("f", "")
        if not path.startswith(RTL_PREFIX):
            continue
        if path not in simulation_only:
            simulation_only[path] = simulation_only_lines(os.path.join(root, path))
        cover = files.setdefault(path, FileCover())
        first = int(fields.get("l", "0"))
        kind = fields.get("t", "")
        skip = simulation_only[path]
        if kind == "line":
            for number in line_ranges(fields.get("S", ""), first):
                if number in skip:
                    cover.excluded_lines.add(number)
                    continue
                cover.lines[number] = cover.lines.get(number, 0) + count
        elif kind == "branch":
            key = (first, int(fields.get("n", "0")), fields.get("o", ""))
            if first in skip:
                cover.excluded_branches.add(key)
                continue
            cover.branches[key] = cover.branches.get(key, 0) + count
        else:
            key = (first, fields.get("h", "").split(".")[-1], fields.get("o", ""))
            cover.user[key] = cover.user.get(key, 0) + count
    return files


def percent(hit, total):
    return "-" if total == 0 else f"{100.0 * hit / total:.1f}"


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else parts[0]


# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

def write_summary(path, runs, files, exclusion_rows, target):
    rows_by_unit = {}
    for name, cover in sorted(files.items()):
        rows_by_unit.setdefault(unit_of(name), []).append((name, cover))

    def counts(covers):
        lines = sum(len(cover.lines) for cover in covers)
        lines_hit = sum(sum(1 for count in cover.lines.values() if count) for cover in covers)
        branches = sum(len(cover.branches) for cover in covers)
        branches_hit = sum(sum(1 for count in cover.branches.values() if count)
                           for cover in covers)
        return lines_hit, lines, branches_hit, branches

    def verdict(lines_hit, lines, branches_hit, branches):
        low = [label for label, hit, total in (("lines", lines_hit, lines),
                                                ("branches", branches_hit, branches))
               if total and 100.0 * hit < target * total]
        return "met" if not low else "below in " + " and ".join(low)

    out = []
    out.append("Tests")
    out.append("=====")
    passed = sum(1 for run in runs if run.passed)
    out.append(f"{passed} passed, {len(runs) - passed} failed, of {len(runs)} run")
    for run in sorted(runs, key=lambda item: item.test.name):
        state = "PASS" if run.passed else "FAIL"
        out.append(f"{state:4}  {run.test.name:36} {run.build.name:40} {run.seconds:8.1f} s"
                   + (f"  {run.reason}" if run.reason else ""))
    out.append("")

    out.append("Exclusions")
    out.append("==========")
    out.append("Simulation-only code (under `ifndef SYNTHESIS and the SL_ASSERT and SL_COVER")
    out.append("macros) is taken out, because synthesis never sees it.")
    out.append(f"{'File':44} {'Lines':>6} {'Branches':>9}")
    for name, excluded_lines, excluded_branches in exclusion_rows:
        out.append(f"{name:44} {excluded_lines:6} {excluded_branches:9}")
    out.append("")

    out.append("Units")
    out.append("=====")
    out.append(f"Target: {target:.0f} % of lines and of branches")
    header = f"{'Unit':16} {'Lines':>11} {'Line %':>7} {'Branches':>11} {'Branch %':>9}  Target"
    out.append(header)
    everything = []
    for unit, members in sorted(rows_by_unit.items()):
        covers = [cover for _, cover in members]
        everything += covers
        lines_hit, lines, branches_hit, branches = counts(covers)
        out.append(f"{unit:16} {lines_hit:5}/{lines:<5} {percent(lines_hit, lines):>7} "
                   f"{branches_hit:5}/{branches:<5} {percent(branches_hit, branches):>9}  "
                   f"{verdict(lines_hit, lines, branches_hit, branches)}")
    lines_hit, lines, branches_hit, branches = counts(everything)
    out.append(f"{'all':16} {lines_hit:5}/{lines:<5} {percent(lines_hit, lines):>7} "
               f"{branches_hit:5}/{branches:<5} {percent(branches_hit, branches):>9}  "
               f"{verdict(lines_hit, lines, branches_hit, branches)}")
    out.append("")

    out.append("Files")
    out.append("=====")
    out.append(f"{'File':44} {'Lines':>11} {'Line %':>7} {'Branches':>11} {'Branch %':>9}"
               f" {'Covers':>7}")
    for name, cover in sorted(files.items()):
        lines_hit, lines, branches_hit, branches = counts([cover])
        covers_hit = sum(1 for count in cover.user.values() if count)
        out.append(f"{name:44} {lines_hit:5}/{lines:<5} {percent(lines_hit, lines):>7} "
                   f"{branches_hit:5}/{branches:<5} {percent(branches_hit, branches):>9} "
                   f"{covers_hit:3}/{len(cover.user):<3}")
    out.append("")

    out.append("Uncovered points")
    out.append("================")
    for name, cover in sorted(files.items()):
        missed_lines = sorted(number for number, count in cover.lines.items() if not count)
        missed_branches = sorted(key for key, count in cover.branches.items() if not count)
        missed_covers = sorted(key for key, count in cover.user.items() if not count)
        if not (missed_lines or missed_branches or missed_covers):
            continue
        out.append(name)
        if missed_lines:
            out.append("  lines    " + compress(missed_lines))
        if missed_branches:
            out.append("  branches " + ", ".join(f"{line}:{kind}" for line, _, kind
                                                in missed_branches))
        if missed_covers:
            out.append("  covers   " + ", ".join(f"{line}:{label}" for line, label, _
                                                in missed_covers))
    out.append("")

    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(out))
    return verdict(lines_hit, lines, branches_hit, branches)


def compress(numbers):
    parts = []
    start = previous = numbers[0]
    for number in numbers[1:] + [None]:
        if number is not None and number == previous + 1:
            previous = number
            continue
        parts.append(str(start) if start == previous else f"{start}-{previous}")
        if number is not None:
            start = previous = number
    return ", ".join(parts)


def check_summary(path):
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    missing = []
    for section in SUMMARY_SECTIONS:
        if section not in lines:
            missing.append(section)
            continue
        index = lines.index(section)
        if index + 2 >= len(lines) or not lines[index + 2].strip():
            missing.append(section + " (empty)")
    return missing


def run_all(order, runs, args, verilator, small_define, root, work_dir):
    for stale in os.listdir(os.path.join(work_dir, "data")):
        os.remove(os.path.join(work_dir, "data", stale))

    stop_event = threading.Event()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        pending = {pool.submit(run_build, build, verilator, small_define, root, work_dir): "build"
                   for build in order}
        try:
            while pending:
                done, _ = concurrent.futures.wait(
                    pending, return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    kind = pending.pop(future)
                    result = future.result()
                    if kind == "build":
                        state = "built" if result.ok else "FAIL "
                        if result.reason == "up to date":
                            state = "kept "
                        print(f"{state} {result.name:44} {result.seconds:7.1f} s"
                              + (f"  {result.reason}" if not result.ok else ""), flush=True)
                        for run in runs:
                            if run.build is result:
                                pending[pool.submit(run_test, run, root, work_dir, args.timeout,
                                                    stop_event)] = "test"
                    else:
                        state = "PASS " if result.passed else "FAIL "
                        print(f"{state} {result.test.name:44} {result.seconds:7.1f} s"
                              + (f"  {result.reason}" if result.reason else ""), flush=True)
        except KeyboardInterrupt:
            stop_event.set()
            for future in pending:
                future.cancel()
            with RUNNING_LOCK:
                for process in RUNNING:
                    try:
                        os.killpg(process.pid, signal.SIGKILL)
                    except ProcessLookupError:
                        pass
            raise


def write_results(path, runs):
    with open(path, "w", encoding="utf-8") as handle:
        for run in runs:
            state = "pass" if run.passed else "fail"
            handle.write(f"{run.test.name}\t{state}\t{run.seconds:.1f}\t{run.data}\t{run.reason}\n")


def read_results(path, runs):
    if not os.path.isfile(path):
        return False
    found = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if len(fields) == 5:
                found[fields[0]] = fields
    for run in runs:
        if run.test.name not in found:
            run.reason = "not run in the earlier run"
            continue
        _, state, seconds, data, reason = found[run.test.name]
        run.passed = state == "pass" and os.path.isfile(data)
        run.seconds = float(seconds)
        run.data = data
        run.reason = reason if run.passed or reason else "coverage data missing"
    return True


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL.")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=1800.0, help="limit of one test, s")
    parser.add_argument("--filter", default="", help="names or glob patterns of tests")
    parser.add_argument("--out-dir", default=os.path.join("build", "coverage"))
    parser.add_argument("--target", type=float, default=90.0, help="line and branch target, %%")
    parser.add_argument("--builds", default="large small", help="builds to run, large small")
    parser.add_argument("--report-only", action="store_true",
                        help="report on the data of the last run without running")
    parser.add_argument("--known", default=os.path.join("doc", "known_issues.rst"))
    args = parser.parse_args()

    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    verilator = os.environ.get("VERILATOR", "verilator")
    merger = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
    small_define = os.environ.get("COVER_SMALL_DEFINE", "+define+SL_BUILD_SMALL")
    for program in (verilator, merger):
        if shutil.which(program) is None:
            print(f"error: '{program}' not found on PATH", file=sys.stderr)
            return 1

    tests, problems = parse_test_lists(root)
    for problem in problems:
        print(f"ERROR {problem}")
    patterns = [word for word in re.split(r"[,\s]+", args.filter) if word]
    tests = select(tests, patterns)
    chosen_builds = args.builds.split()
    tests = [test for test in tests if test.build in chosen_builds]
    if not tests:
        print(f"error: no test matching '{args.filter}' in builds {args.builds}", file=sys.stderr)
        return 1
    known = parse_known_issues(os.path.join(root, args.known))

    work_dir = os.path.abspath(os.path.join(root, args.out_dir))
    for folder in ("obj", "logs", "data"):
        os.makedirs(os.path.join(work_dir, folder), exist_ok=True)

    # Builds and runs
    builds = {}
    runs = []
    for test in tests:
        build_words, run_words, random_init = split_words(test)
        key = (test.file_list, test.top, test.build, tuple(build_words))
        if key not in builds:
            builds[key] = Build(test.file_list, test.top, test.build, build_words)
        runs.append(Run(test, builds[key], run_words, random_init))

    # The switch builds take longest, so they start first
    order = sorted(builds.values(), key=lambda item: (item.top != "tb_top", item.name))
    print(f"coverage: {len(order)} builds, {len(runs)} tests, {args.jobs} jobs", flush=True)

    if args.report_only:
        if not read_results(os.path.join(work_dir, "results.tsv"), runs):
            print("error: no results of an earlier run to report on", file=sys.stderr)
            return 1
    else:
        run_all(order, runs, args, verilator, small_define, root, work_dir)
        write_results(os.path.join(work_dir, "results.tsv"), runs)

    # A source saved after its model was built would be annotated wrongly
    stale = []
    for build in order:
        directory, _, command_text = build_command(build, verilator, small_define, work_dir)
        if any(run.passed for run in runs if run.build is build) \
                and not up_to_date(directory, command_text, root):
            stale.append(build.name)
    if stale:
        print("error: sources changed after these models were built, run again: "
              + " ".join(stale), file=sys.stderr)
        return 1

    # Merge
    data = [run.data for run in runs if run.passed]
    merged = os.path.join(work_dir, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if not data:
        print("error: no coverage data was written", file=sys.stderr)
        return 1
    status = subprocess.call([merger, "--write", merged] + data, cwd=root)
    if status != 0 or not os.path.isfile(merged):
        print(f"error: {merger} could not merge the coverage data", file=sys.stderr)
        return 1
    points, parse_problems = read_points(merged)
    for problem in parse_problems:
        print(f"ERROR {problem}")
    files = tally(points, root)
    if not files:
        print("error: the coverage data holds no point of the RTL", file=sys.stderr)
        return 1

    # RTL points alone, for the annotated sources
    rtl_data = os.path.join(work_dir, "rtl.dat")
    with open(merged, encoding="utf-8", errors="replace") as source, \
            open(rtl_data, "w", encoding="utf-8") as target:
        for line in source:
            if line.startswith("#") or f"\x01f\x02{RTL_PREFIX}" in line:
                target.write(line)
    annotated = os.path.join(work_dir, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    status = subprocess.call([merger, "--annotate", annotated, "--annotate-min", "1", "--annotate-all",
                              "--annotate-points", rtl_data], cwd=root,
                             stdout=subprocess.DEVNULL)
    # The annotated copies are named by the file name alone
    missing_annotated = [name for name in files
                         if not os.path.isfile(os.path.join(annotated, os.path.basename(name)))]
    if status != 0:
        print(f"error: {merger} could not annotate the sources", file=sys.stderr)
        return 1
    if missing_annotated:
        print("error: no annotated source for " + ", ".join(sorted(missing_annotated)),
              file=sys.stderr)
        return 1

    # Summary
    exclusion_rows = [(name, len(cover.excluded_lines), len(cover.excluded_branches))
                      for name, cover in sorted(files.items())
                      if cover.excluded_lines or cover.excluded_branches]
    summary = os.path.join(work_dir, "summary.txt")
    overall = write_summary(summary, runs, files, exclusion_rows, args.target)
    missing = check_summary(summary)
    if missing:
        print("error: summary lacks " + ", ".join(missing), file=sys.stderr)
        return 1
    with open(summary, encoding="utf-8") as handle:
        text = handle.read()
    start = text.index("Units\n=====")
    print(text[start:text.index("Files\n=====")].rstrip())
    print(f"coverage: reports in {os.path.relpath(work_dir, root)} (summary.txt, annotated/)")

    failed = [run for run in runs if not run.passed and run.test.name not in known]
    expected = [run for run in runs if not run.passed and run.test.name in known]
    for run in expected:
        print(f"KNOWN {run.test.name}: {run.reason}")
    if failed or problems or parse_problems:
        print(f"error: {len(failed)} tests failed under Verilator: "
              + " ".join(sorted(run.test.name for run in failed)), file=sys.stderr)
        return 1
    print(f"coverage: {len(runs)} tests passed, overall target {overall}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
