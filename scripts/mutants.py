#!/usr/bin/env python3
# =============================================================================
# mutants.py: draws and runs one-line RTL mutants
# =============================================================================

import argparse
import concurrent.futures
import csv
import fnmatch
import os
import re
import shutil
import subprocess
import sys

TABLE = os.path.join("dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new",
           "test", "joined", "status"]

# -----------------------------------------------------------------------------
# Fault operators, tried in this order
# -----------------------------------------------------------------------------

OPERATORS = [
    ("eq-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-eq", r"!=(?!=)", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<![<\s])\s<\s(?![=<])", " <= "),
    ("ge-gt", r"\s>=\s", " > "),
    ("gt-ge", r"(?<![>\-=])\s>\s(?![=>])", " >= "),
    ("plus-minus", r"\s\+\s", " - "),
    ("minus-plus", r"\s-\s", " + "),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("not-drop", r"!(?=[A-Za-z_(])", ""),
    ("inv-drop", r"~(?=[A-Za-z_(])", ""),
    ("fill-flip", r"'0(?![0-9a-zA-Z_])", "'1"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|valid|ready|state|grant|done|full|empty|enable|busy|"
    r"pending|last|first|up)\b|_valid|_ready|_state|_grant|_en\b|_full|_empty")

# Declarations, loop headers and simulation-only lines carry no fault worth a test
SKIP_LINE = re.compile(
    r"^\s*(//|`|import|localparam|parameter|typedef|module|endmodule|input|"
    r"output|logic|function|endfunction|assert|assume|cover|for\s*\(|\$)")


def units(root, exclude=()):
    found = {}
    for entry in sorted(os.listdir(os.path.join(root, "rtl"))):
        folder = os.path.join(root, "rtl", entry)
        if os.path.isdir(folder) and entry not in ("top",):
            files = sorted(f for f in os.listdir(folder)
                           if f.endswith(".sv") and not f.endswith("_pkg.sv")
                           and not any(fnmatch.fnmatch(f, pattern) for pattern in exclude))
            if files:
                found[entry] = [os.path.join("rtl", entry, f) for f in files]
    return found


def candidates(root, unit_files):
    lines = []
    for unit, files in unit_files.items():
        for path in files:
            in_assert_block = False
            with open(os.path.join(root, path), encoding="utf-8") as handle:
                for number, text in enumerate(handle, start=1):
                    stripped = text.strip()
                    if "ifndef SYNTHESIS" in stripped:
                        in_assert_block = True
                    if in_assert_block:
                        if stripped.startswith("`endif"):
                            in_assert_block = False
                        continue
                    if not stripped or SKIP_LINE.match(text):
                        continue
                    code = text.split("//", 1)[0]
                    for name, pattern, replacement in OPERATORS:
                        if re.search(pattern, code):
                            kind = "control" if CONTROL_WORDS.search(code) else "data"
                            lines.append((unit, path, number, kind, text.rstrip("\n")))
                            break
    return lines


def shuf_pick(items, count):
    """Draws count items with shuf, the draw that the table records."""
    if count <= 0 or not items:
        return []
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count)], input=text, text=True,
                         capture_output=True, check=True).stdout
    return [items[int(word)] for word in out.split()]


def mutate(text, operator_name=None):
    code, _, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        if operator_name and name != operator_name:
            continue
        match = re.search(pattern, code)
        if match:
            new_code = code[:match.start()] + replacement + code[match.end():]
            return name, new_code + (("//" + comment) if comment else "")
    return None, None


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------

def read_table(root):
    path = os.path.join(root, TABLE)
    if not os.path.exists(path):
        return []
    with open(path, encoding="utf-8", newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(root, rows):
    path = os.path.join(root, TABLE)
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w", encoding="utf-8", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(root, count, unit_names, tests, exclude):
    rows = read_table(root)
    taken = {(r["file"], r["line"]) for r in rows}
    unit_files = {u: f for u, f in units(root, exclude).items() if u in unit_names}
    pool = [c for c in candidates(root, unit_files) if (c[1], str(c[2])) not in taken]
    control = [c for c in pool if c[3] == "control"]
    data = [c for c in pool if c[3] == "data"]
    picked = shuf_pick(control, count // 2) + shuf_pick(data, count - count // 2)
    next_id = 1 + max((int(r["id"][1:]) for r in rows), default=0)
    for unit, path, number, kind, text in picked:
        operator, new = mutate(text)
        rows.append({
            "id": f"M{next_id:02d}", "unit": unit, "file": path, "line": str(number),
            "kind": kind, "operator": operator, "old": text.strip(),
            "new": new.strip(),
            "test": tests.get(os.path.basename(path), tests.get(unit, "")), "joined": "no",
            "status": "active"})
        next_id += 1
    write_table(root, rows)
    print(f"drew {len(picked)} mutants into {TABLE}")


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

COPY_ITEMS = ["rtl", "dv", "scripts", "tools", "lint", "syn", "Makefile", "doc"]


def test_build(root, name):
    """The build a test runs in, from its tests.list line."""
    for folder in sorted(os.listdir(os.path.join(root, "dv"))):
        path = os.path.join(root, "dv", folder, "tests.list")
        if os.path.exists(path):
            with open(path, encoding="utf-8") as handle:
                for line in handle:
                    words = line.split("#", 1)[0].split()
                    if len(words) >= 2 and words[0] == name:
                        return words[1]
    return "large"


def run_one(root, row, work, timeout):
    copy = os.path.join(work, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in COPY_ITEMS:
        source = os.path.join(root, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(copy, item))
        elif os.path.exists(source):
            shutil.copy2(source, os.path.join(copy, item))

    target = os.path.join(copy, row["file"])
    with open(target, encoding="utf-8") as handle:
        lines = handle.readlines()
    # A line that moved keeps its mutant: the nearest line with the same text
    recorded = int(row["line"])
    places = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return row, "line gone", ""
    number = min(places, key=lambda place: abs(place - recorded))
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(target, "w", encoding="utf-8") as handle:
        handle.writelines(lines)

    log_path = os.path.join(copy, "mutant.log")
    defines = [["-DSL_BUILD_SMALL"]] if test_build(root, row["test"]) == "small" else [[]]
    for define in defines:
        compiled = subprocess.run(
            ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--top-module", "sl_tsn_switch", "-f", "rtl/sl_tsn_switch.f"] + define,
            cwd=copy, capture_output=True, text=True)
        if compiled.returncode != 0:
            return row, "build error (not a kill)", log_path
    try:
        result = subprocess.run(
            # The bracket makes the runner's pattern match the name exactly
            ["make", "--no-print-directory", "-C", copy, "test",
             f"TESTS=[{row['test'][0]}]{row['test'][1:]}",
             # Each copy compiles once, so a kept image would only fill the disk
             "JOBS=1", "SIM_CACHE="], capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "wall-clock time-out (not a kill)", log_path
    output = result.stdout + result.stderr
    with open(log_path, "w", encoding="utf-8") as handle:
        handle.write(output)

    summary = re.search(r"^(\d+) passed, (\d+) failed$", output, re.MULTILINE)
    if not summary:
        return row, "no summary (not a kill)", log_path
    if int(summary.group(2)) == 0:
        return row, "survived", log_path
    if "time-out" in output or "timed out" in output:
        return row, "wall-clock time-out (not a kill)", log_path

    # A kill needs a failure reported by the running simulation: a failed
    # check, an assertion or the cycle watchdog. A test that never started
    # counts as a build error.
    test_log = os.path.join(copy, "build", "test", row["test"] + ".log")
    text = ""
    if os.path.exists(test_log):
        with open(test_log, encoding="utf-8", errors="replace") as handle:
            text = handle.read(64 << 20)
    if not re.search(r"TEST FAILED|^ERROR: ", text, re.MULTILINE):
        return row, "no simulation failure in the log (not a kill)", log_path
    return row, "killed", log_path


def apply(root, ident, out):
    """Writes the file of one mutant, with the mutant applied, to out."""
    rows = [r for r in read_table(root) if r["id"] == ident]
    if not rows:
        print(f"error: no mutant {ident}", file=sys.stderr)
        return 1
    row = rows[0]
    with open(os.path.join(root, row["file"]), encoding="utf-8") as handle:
        lines = handle.readlines()
    recorded = int(row["line"])
    places = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        print(f"error: the line of {ident} is gone", file=sys.stderr)
        return 1
    number = min(places, key=lambda place: abs(place - recorded))
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    os.makedirs(os.path.dirname(os.path.abspath(out)), exist_ok=True)
    with open(out, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return 0


def run(root, ids, jobs, timeout, joined_only):
    rows = read_table(root)
    selected = [r for r in rows if r["status"] == "active"
                and (not ids or r["id"] in ids)
                and (r["joined"] == "yes" or not joined_only)]
    if not selected:
        print("error: no mutant selected", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1
    work = os.path.join(root, "build", "mutants")
    os.makedirs(work, exist_ok=True)
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_one, root, r, work, timeout) for r in selected]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, log = future.result()
            outcomes.append((row, verdict))
            print(f"{row['id']:4} {row['unit']:13} {row['test']:34} {verdict}", flush=True)
    waived = [r for r in rows if r["status"].startswith(("waived", "equivalent"))]
    for row in waived:
        print(f"{row['id']:4} {row['unit']:13} {'':34} {row['status']}")
    killed = sum(1 for _, v in outcomes if v == "killed")
    failed = len(outcomes) - killed
    print(f"{killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=os.getcwd())
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--units", nargs="+", required=True)
    draw_parser.add_argument("--exclude", nargs="*", default=[],
                             help="file name patterns left out of the draw")
    draw_parser.add_argument("--test", action="append", default=[],
                             help="unit=test-name or file.sv=test-name")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--all", action="store_true",
                            help="also mutants of units that have not joined")
    apply_parser = sub.add_parser("apply", help="write one mutated file")
    apply_parser.add_argument("id")
    apply_parser.add_argument("--out", required=True)
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    if args.command == "draw":
        tests = dict(item.split("=", 1) for item in args.test)
        draw(root, args.count, args.units, tests, args.exclude)
        return 0
    if args.command == "apply":
        return apply(root, args.id, args.out)
    return run(root, args.ids, args.jobs, args.timeout, not args.all)


if __name__ == "__main__":
    sys.exit(main())
