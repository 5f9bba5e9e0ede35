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
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import judge, parse_known_issues, parse_test_lists, select  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

ROOT          = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD_OPTIONS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
                 "-Wno-fatal", "--timescale", "1ns/1ps", "--x-initial", "unique"]
RANDOM_RESET  = "+verilator+rand+reset+2"
BUILD_WORD    = re.compile(r"^(-G|-D|\+define\+|-pvalue\+)")

# The models are built unoptimized. The top-level model is about 50 MB of C++
# in two units, and optimizing the first of them alone outlasted a whole
# unoptimized build.
BUILD_OPTIONS += ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]

# lcov filters only the languages it knows, so the sources are declared as C.
# Its region filter then drops every point from `ifndef SYNTHESIS up to the
# next `else or `endif, and every line that calls an assertion or cover
# macro. The `else and `endif of other conditionals end no region and are
# reported as mismatches, which are the only mismatches accepted.
EXCLUDE = ["--rc", "c_file_extensions=sv,svh", "--filter", "region",
           "--ignore-errors", "mismatch",
           "--rc", r"lcov_excl_start=^\s*`ifndef\s+SYNTHESIS\b",
           "--rc", r"lcov_excl_stop=^\s*`(else|endif)\b",
           "--rc", r"lcov_excl_line=`SL_(ASSERT|COVER)"]

# Files that build no hardware are left out by name. The tiling choice of the
# RAM macro wrappers runs only while the design is elaborated.
ELABORATION_ONLY = ["rtl/common/sl_ram_shape_pkg.sv"]

STRAY_END = re.compile(r"\(mismatch\) .*: found .* directive at line \d+ without matching ")
SUMMARY   = re.compile(r"^\s*(lines|branches)\.*:\s*[\d.]+% \((\d+) of (\d+) \1\)\s*$")


# A build that runs out of time loses only Verilator itself, and the compiler
# jobs it started run on to their end.
def run(command, log_path, timeout):
    """Exit status, or None when the command ran out of time."""
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("# " + shlex.join(command) + "\n")
        log.flush()
        try:
            return subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


def tool(command):
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    return result.returncode, result.stdout + result.stderr


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL.")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=1800.0, help="limit of a build or test, s")
    parser.add_argument("--filter", default="", help="names or glob patterns of tests")
    parser.add_argument("--builds", default="large small")
    parser.add_argument("--target", type=float, default=90.0, help="line and branch target, %%")
    parser.add_argument("--out-dir", default=os.path.join("build", "coverage"))
    args = parser.parse_args()

    verilator, merger, lcov, genhtml = (os.environ.get(name, default) for name, default in (
        ("VERILATOR", "verilator"), ("VERILATOR_COVERAGE", "verilator_coverage"),
        ("LCOV", "lcov"), ("GENHTML", "genhtml")))
    small_define = shlex.split(os.environ.get("COVER_SMALL_DEFINE", "+define+SL_BUILD_SMALL"))
    missing = [name for name in (verilator, merger, lcov, genhtml) if not shutil.which(name)]
    if missing:
        sys.exit("error: not found on PATH: " + " ".join(missing))
    stale = [path for path in ELABORATION_ONLY if not os.path.isfile(os.path.join(ROOT, path))]
    if stale:
        sys.exit("error: file to leave out not found: " + " ".join(stale))

    # Test selection
    tests, problems = parse_test_lists(ROOT)
    tests = select(tests, [word for word in re.split(r"[,\s]+", args.filter) if word])
    tests = [test for test in tests if test.build in args.builds.split()]
    if problems or not tests:
        sys.exit("error: " + ("\n".join(problems) or f"no test matches '{args.filter}'"))

    work = os.path.join(ROOT, args.out_dir)
    shutil.rmtree(os.path.join(work, "data"), ignore_errors=True)
    for folder in ("obj", "logs", "data"):
        os.makedirs(os.path.join(work, folder), exist_ok=True)

    # One model per file list, top, build and parameter override
    models = {}
    for test in tests:
        words = [word for word in test.extra if BUILD_WORD.match(word)]
        name = "_".join([os.path.splitext(os.path.basename(test.file_list))[0], test.top,
                         test.build] + [re.sub(r"[^A-Za-z0-9]+", "", word) for word in words])
        command = [verilator] + BUILD_OPTIONS + (small_define if test.build == "small" else [])
        command += ["-f", test.file_list, "--top-module", test.top] + words
        command += ["-Mdir", os.path.join(work, "obj", name), "-o", "sim", "-j", "1"]
        models.setdefault(name, (command, []))[1].append(test)

    def build(name):
        status = run(models[name][0], os.path.join(work, "logs", f"build_{name}.log"), args.timeout)
        if status is None:
            return f"build ran out of time after {args.timeout:g} s"
        return "" if status == 0 else f"build failed with status {status}"

    def simulate(test, name):
        data = os.path.join(work, "data", f"{test.name}.dat")
        command = [os.path.join(work, "obj", name, "sim"), f"+verilator+seed+{test.seed}",
                   f"+verilator+coverage+file+{data}"]
        for word in test.extra:
            if word.startswith("random-init="):
                command.append(RANDOM_RESET)
            elif not BUILD_WORD.match(word):
                command.append(word)
        log_path = os.path.join(work, "logs", f"{test.name}.log")
        status = run(command, log_path, args.timeout)
        if status is None:
            return f"time-out after {args.timeout:g} s"
        with open(log_path, encoding="utf-8", errors="replace") as log:
            passed, reason = judge(status, log.read().split("\n", 1)[-1])
        if passed and not os.path.isfile(data):
            return "no coverage data"
        if not passed and os.path.isfile(data):
            os.remove(data)
        return reason

    # A test listed in doc/known_issues.rst that fails is reported and not
    # counted as failed, as in make test. The data of a failing test is dropped.
    known = parse_known_issues(os.path.join(ROOT, "doc", "known_issues.rst"))
    failures, expected = {}, {}

    # Builds and runs, the top-level models first as they take longest
    print(f"coverage: {len(models)} models, {len(tests)} tests, {args.jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        pending = {pool.submit(build, name): (name, models[name][1])
                   for name in sorted(models, key=lambda name: "_tb_top_" not in name)}
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when="FIRST_COMPLETED")
            for future in done:
                (name, members), reason = pending.pop(future), future.result()
                label = "KNOWN" if reason and name in known else "FAIL " if reason else "ok   "
                print(f"{label} {name} {reason}".rstrip(), flush=True)
                if not members and reason:
                    (expected if name in known else failures)[name] = reason
                for test in members:
                    if reason:
                        failures[test.name] = reason
                    else:
                        pending[pool.submit(simulate, test, name)] = (test.name, [])

    # Verilator merges the tests of each model, and lcov merges the models,
    # which adds up the records of one source line and branch across
    # testbenches. Verilator alone would keep one record per testbench.
    exports = []
    for name, (_, members) in sorted(models.items()):
        data = [os.path.join(work, "data", f"{test.name}.dat") for test in members]
        data = [path for path in data if os.path.isfile(path)]
        if data:
            exports.append(os.path.join(work, "data", f"{name}.info"))
            status, text = tool([merger, "--write-info", exports[-1]] + data)
            if status != 0 or not os.path.isfile(exports[-1]):
                sys.exit(text + f"error: {merger} could not export the data of {name}")
    if not exports:
        sys.exit(f"error: no coverage data was written, {len(failures)} builds or tests failed")
    exported, traced = (os.path.join(work, name) for name in ("all.info", "rtl.info"))
    status, text = tool([lcov, "--branch-coverage", "--output-file", exported]
                        + [word for path in exports for word in ("--add-tracefile", path)])
    if status != 0 or not os.path.isfile(exported):
        sys.exit(text + "error: lcov could not merge the models")

    # Exclusions. lcov refuses a pattern that matches no file, and Verilator
    # writes no points for a function that only elaboration calls.
    with open(exported, encoding="utf-8") as handle:
        sources = {line[3:].strip() for line in handle if line.startswith("SF:")}
    leave_out = [path for path in ELABORATION_ONLY if path in sources]
    status, text = tool([lcov, "--branch-coverage"] + EXCLUDE
                        + ["--extract", exported, "rtl/*", "--output-file", traced]
                        + [word for path in leave_out for word in ("--exclude", path)])
    odd = [line for line in text.splitlines()
           if "(mismatch)" in line and not STRAY_END.search(line)]
    if status != 0 or odd or not os.path.isfile(traced):
        sys.exit(text + "error: lcov could not extract the RTL")
    excluded = "Filter suppressions: none\n"
    if "Filter suppressions" in text:
        excluded = text[text.index("Filter suppressions"):text.find("Message summary")]

    # Summaries of the whole RTL and of each unit
    with open(traced, encoding="utf-8") as handle:
        units = sorted({line.split("/")[1] for line in handle if line.startswith("SF:rtl/")})
    rows = [f"{'Unit':14}{'Lines':>17}{'%':>7}{'Branches':>17}{'%':>7}   Target {args.target:g} %"]
    below = []

    # A unit that no passing test reached has no figures and fails the target
    for unit in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if os.path.isdir(os.path.join(ROOT, "rtl", unit)) and unit not in units:
            rows.append(f"{unit:14}{'no data':>17}")
            below.append(f"{unit} (no data)")

    for unit in units + ["all"]:
        include = [] if unit == "all" else ["--include", f"rtl/{unit}/*"]
        status, text = tool([lcov, "--branch-coverage", "--summary", traced] + include)
        figures = {match[1]: (int(match[2]), int(match[3]))
                   for match in map(SUMMARY.match, text.splitlines()) if match}
        if status != 0 or len(figures) != 2:
            sys.exit(text + f"error: no line and branch summary from lcov for {unit}")
        low = [kind for kind, (hit, total) in figures.items() if 100 * hit < args.target * total]
        below += [f"{unit} {kind}" for kind in low]
        cells = "".join(f"{hit:7d} of {total:<6d}{100.0 * hit / total:7.1f}"
                        for hit, total in (figures["lines"], figures["branches"]))
        rows.append(f"{unit:14}{cells}   {'below in ' + ' and '.join(low) if low else 'met'}")
    rows = rows[:1] + sorted(rows[1:-1]) + rows[-1:]
    excluded += "".join(f"Left out, builds no hardware: {path}"
                        f"{'' if path in leave_out else ' (held no points)'}\n"
                        for path in ELABORATION_ONLY)
    report = text + excluded + "\n" + "\n".join(rows) + "\n"
    with open(os.path.join(work, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(report)
    print(report, end="")

    # Annotated sources
    status, text = tool([genhtml, "--branch-coverage", "--quiet", "--output-directory",
                         os.path.join(work, "html"), traced])
    if status != 0:
        sys.exit(text + "error: genhtml could not annotate the sources")

    # Verdict
    if expected:
        print(f"coverage: {len(expected)} known failures left out: " + " ".join(sorted(expected)))
    if failures:
        sys.exit(f"error: {len(failures)} of {len(tests)} tests failed: "
                 + " ".join(sorted(failures)))
    if below:
        sys.exit(f"error: below {args.target:g} %: " + ", ".join(below))
    print(f"coverage: {len(tests)} tests passed, target met, reports in {args.out_dir}")


if __name__ == "__main__":
    main()
