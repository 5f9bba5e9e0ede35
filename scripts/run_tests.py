#!/usr/bin/env python3
# =============================================================================
# run_tests.py: runs the simulation tests of dv/*/tests.list
# =============================================================================

import argparse
import concurrent.futures
import fnmatch
import glob
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

BUILDS = ("large", "small")
PASS_TEXT = "TEST PASSED"
MAX_LOG_BYTES = 256 << 20

# Any of these in a log fails the test, whatever the exit status
FAILURE_PATTERNS = [
    ("TEST FAILED", re.compile(r"TEST FAILED")),
    ("error message", re.compile(r"\b(Error|ERROR)\b")),
    ("fatal message", re.compile(r"\$fatal|\b(Fatal|FATAL)\b")),
    ("assertion failure", re.compile(r"assert\w*\b.*\bfail", re.IGNORECASE)),
]

KNOWN_BULLET = re.compile(r"^\*\s+Test\s+``([^`]+)``\s*:\s*(.*)$")

# Simulator processes still running, killed on an interrupt
RUNNING = set()
RUNNING_LOCK = threading.Lock()


class Test:
    def __init__(self, name, build, seed, top, file_list, extra, origin):
        self.name = name
        self.build = build
        self.seed = seed
        self.top = top
        self.file_list = file_list
        self.extra = extra
        self.origin = origin


class Result:
    def __init__(self, test, passed, reason, seconds):
        self.test = test
        self.passed = passed
        self.reason = reason
        self.seconds = seconds


# -----------------------------------------------------------------------------
# Test lists
# -----------------------------------------------------------------------------

def parse_test_lists(root):
    tests = []
    problems = []
    for path in sorted(glob.glob(os.path.join(root, "dv", "*", "tests.list"))):
        relative = os.path.relpath(path, root)
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate(handle, start=1):
                text = line.split("#", 1)[0].strip()
                if not text:
                    continue
                origin = f"{relative}:{number}"
                try:
                    words = shlex.split(text)
                except ValueError as error:
                    problems.append(f"{origin}: cannot parse line ({error})")
                    continue
                if len(words) < 5:
                    problems.append(f"{origin}: expected name, build, seed, top and file list")
                    continue
                name, build, seed, top, file_list = words[:5]
                if build not in BUILDS:
                    problems.append(f"{origin}: build '{build}' is neither large nor small")
                    continue
                if not seed.isdigit():
                    problems.append(f"{origin}: seed '{seed}' is not a number")
                    continue
                if not os.path.isfile(os.path.join(root, file_list)):
                    problems.append(f"{origin}: file list '{file_list}' does not exist")
                    continue
                tests.append(Test(name, build, seed, top, file_list, words[5:], origin))

    # A repeated name would share a log, so only its first line runs
    seen = {}
    unique = []
    for test in tests:
        if test.name in seen:
            problems.append(f"{test.origin}: test name '{test.name}' already used at {seen[test.name]}")
        else:
            seen[test.name] = test.origin
            unique.append(test)
    return unique, problems


def parse_known_issues(path):
    known = {}
    if not os.path.isfile(path):
        print(f"warning: {path} not found, no test is expected to fail", file=sys.stderr)
        return known
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    index = 0
    while index < len(lines):
        match = KNOWN_BULLET.match(lines[index])
        index += 1
        if not match:
            continue
        reason = [match.group(2).strip()]
        # Indented lines continue the bullet
        while index < len(lines) and lines[index].startswith("  ") and lines[index].strip():
            reason.append(lines[index].strip())
            index += 1
        known[match.group(1)] = " ".join(part for part in reason if part)
    return known


def split_patterns(text):
    return [word for word in re.split(r"[,\s]+", text) if word]


def select(tests, patterns):
    if not patterns:
        return tests
    chosen = []
    for test in tests:
        for pattern in patterns:
            if any(mark in pattern for mark in "*?["):
                hit = fnmatch.fnmatchcase(test.name, pattern)
            else:
                hit = pattern in test.name
            if hit:
                chosen.append(test)
                break
    return chosen


# -----------------------------------------------------------------------------
# Running one test
# -----------------------------------------------------------------------------

def judge(returncode, log_text):
    if returncode != 0:
        return False, f"simulator exit status {returncode}"
    for label, pattern in FAILURE_PATTERNS:
        match = pattern.search(log_text)
        if match:
            line = log_text[: match.start()].count("\n") + 1
            return False, f"{label} in log line {line}"
    if PASS_TEXT not in log_text:
        return False, f"no '{PASS_TEXT}' in log"
    return True, ""


def expand_extra(test):
    """Turns random-init=MODULE into the simulator's random start options."""
    words = []
    for word in test.extra:
        if word.startswith("random-init="):
            template = os.environ.get("SIM_RANDOM_INIT", "")
            if not template:
                raise RuntimeError("SIM_RANDOM_INIT is not set; run the tests through make test")
            module = word.split("=", 1)[1]
            words += shlex.split(template.format(seed=test.seed, module=module))
        else:
            words.append(word)
    return words


def run_test(test, sim, small_define, root, log_dir, timeout, stop_event):
    command = shlex.split(sim) + ["-f", test.file_list, "--top", test.top, "--seed", test.seed]
    if test.build == "small":
        command += shlex.split(small_define)
    command += expand_extra(test)
    log_path = os.path.join(log_dir, f"{test.name}.log")
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("# " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        if stop_event.is_set():
            return Result(test, False, "not run, interrupted", 0.0)
        try:
            process = subprocess.Popen(
                command,
                cwd=root,
                stdout=log,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                start_new_session=True,
            )
        except OSError as error:
            return Result(test, False, f"cannot start simulator ({error})", 0.0)
        with RUNNING_LOCK:
            RUNNING.add(process)
        timed_out = False
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            timed_out = True
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
        finally:
            with RUNNING_LOCK:
                RUNNING.discard(process)
    seconds = time.monotonic() - start
    if timed_out:
        return Result(test, False, f"time-out after {timeout} s", seconds)
    # A log that floods is a failing test, and is not read whole
    if os.path.getsize(log_path) > MAX_LOG_BYTES:
        return Result(test, False, f"log over {MAX_LOG_BYTES >> 20} MiB, see "
                      f"{os.path.relpath(log_path, root)}", seconds)
    with open(log_path, encoding="utf-8", errors="replace") as log:
        text = log.read().split("\n", 1)[-1]
    passed, reason = judge(process.returncode, text)
    if not passed:
        reason += f", see {os.path.relpath(log_path, root)}"
    return Result(test, passed, reason, seconds)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Run the simulation tests of dv/*/tests.list.")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600.0, help="wall-clock limit of one test, s")
    parser.add_argument("--filter", default="", help="names or glob patterns, comma or space separated")
    parser.add_argument("--log-dir", default=os.path.join("build", "test"))
    parser.add_argument("--known", default=os.path.join("doc", "known_issues.rst"))
    parser.add_argument("--first", default="",
                        help="names or glob patterns of tests started ahead of the rest")
    parser.add_argument("--list", action="store_true", help="only list the selected tests")
    args = parser.parse_args()

    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    sim = os.environ.get("SIM", "").strip()
    small_define = os.environ.get("SIM_SMALL_DEFINE", "+define+SL_BUILD_SMALL")

    tests, problems = parse_test_lists(root)
    patterns = split_patterns(args.filter)
    tests = select(tests, patterns)

    # The longest tests start first, so that none of them is left running
    # alone at the end
    first = select(tests, split_patterns(args.first))
    if first:
        chosen = set(id(test) for test in first)
        tests = first + [test for test in tests if id(test) not in chosen]

    if args.list:
        for test in tests:
            print(f"{test.name:32} {test.build:5} {test.seed:>6} {test.top}")
        return 0

    for problem in problems:
        print(f"ERROR {problem}")
    if not sim:
        print("error: SIM is not set; run the tests through make test", file=sys.stderr)
        print(f"0 passed, {len(tests) + len(problems)} failed")
        return 1
    if shutil.which(shlex.split(sim)[0]) is None:
        print(f"error: simulator '{shlex.split(sim)[0]}' not found on PATH", file=sys.stderr)
        print(f"0 passed, {len(tests) + len(problems)} failed")
        return 1
    if not tests:
        what = f"matching '{args.filter}'" if patterns else "in dv/*/tests.list"
        print(f"error: no test {what}", file=sys.stderr)
        print(f"0 passed, {len(problems)} failed")
        return 1

    known = parse_known_issues(os.path.join(root, args.known))
    log_dir = os.path.join(root, args.log_dir)
    os.makedirs(log_dir, exist_ok=True)

    stop_event = threading.Event()
    passed = failed = 0
    known_failures = []
    unexpected = []
    width = max(len(test.name) for test in tests)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [
            pool.submit(run_test, test, sim, small_define, root, log_dir, args.timeout, stop_event)
            for test in tests
        ]
        try:
            for future in concurrent.futures.as_completed(futures):
                result = future.result()
                name = result.test.name
                timing = f"{result.seconds:7.1f} s"
                if result.passed and name in known:
                    passed += 1
                    print(f"XPASS {name:{width}} {timing}  listed as known: {known[name]}", flush=True)
                elif result.passed:
                    passed += 1
                    print(f"PASS  {name:{width}} {timing}", flush=True)
                elif name in known:
                    known_failures.append((name, known[name]))
                    print(f"KNOWN {name:{width}} {timing}  {result.reason}", flush=True)
                else:
                    failed += 1
                    unexpected.append(name)
                    print(f"FAIL  {name:{width}} {timing}  {result.reason}", flush=True)
        except KeyboardInterrupt:
            stop_event.set()
            for future in futures:
                future.cancel()
            with RUNNING_LOCK:
                for process in RUNNING:
                    try:
                        os.killpg(process.pid, signal.SIGKILL)
                    except ProcessLookupError:
                        pass
            raise

    failed += len(problems)
    if known_failures:
        print("Known failures:")
        for name, reason in sorted(known_failures):
            print(f"  {name}: {reason}")
    if unexpected:
        print("Unexpected failures: " + " ".join(sorted(unexpected)))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
