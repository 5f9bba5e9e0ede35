#!/usr/bin/env python3
# =============================================================================
# summary.py: table and pass check of the synthesis runs
# =============================================================================

import pathlib
import sys

REPORTS = ("netlist.v", "results.rpt", "cells.rpt", "worst_path.rpt", "failing_end.rpt",
           "failing_paths.rpt", "summary.txt")
KEYS = ("unit", "cells", "area", "registers", "macros", "wns")


def read_summary(path):
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if "=" not in line:
            raise ValueError(f"{path}:{number}: unparsed line: {line!r}")
        key, value = line.split("=", 1)
        values[key] = value
    return values


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: summary.py SYNTH_DIR UNIT..")
    synth_dir = pathlib.Path(sys.argv[1])
    failures = []
    rows = []

    for unit in sys.argv[2:]:
        unit_dir = synth_dir / unit
        missing = [name for name in REPORTS if not (unit_dir / name).is_file()]
        if missing:
            failures.append(f"{unit}: missing {', '.join(missing)}")
            continue
        try:
            values = read_summary(unit_dir / "summary.txt")
        except ValueError as error:
            failures.append(str(error))
            continue
        absent = [key for key in KEYS if key not in values]
        clocks = sorted(key[len("slack."):] for key in values if key.startswith("slack."))
        if absent or not clocks:
            failures.append(f"{unit}: summary lacks {', '.join(absent) or 'clock slacks'}")
            continue

        slacks = []
        for clock in clocks:
            text = values[f"slack.{clock}"]
            if text == "none":
                failures.append(f"{unit}: no path of {clock} is timed")
                slacks.append(f"{clock} none")
                continue
            slack = float(text)
            slacks.append(f"{clock} {slack:.0f}")
            if slack < 0:
                failures.append(f"{unit}: {clock} slack {slack:.1f} ps at "
                                f"{values.get(f'end.{clock}', '?')}")
        if float(values["wns"]) < 0 and not any(f"{unit}:" in item for item in failures):
            failures.append(f"{unit}: worst slack {values['wns']} ps")
        rows.append((unit, values["cells"], values["area"], values["macros"], ", ".join(slacks)))

    header = ("unit", "cells", "area um2", "RAM macros", "worst setup slack ps")
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())

    if failures:
        print("synth: failed", file=sys.stderr)
        for item in failures:
            print(f"  {item}", file=sys.stderr)
        sys.exit(1)
    print("synth: passed")


if __name__ == "__main__":
    main()
