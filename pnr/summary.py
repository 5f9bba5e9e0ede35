#!/usr/bin/env python3
# =============================================================================
# summary.py: table and pass check of the layout runs
# =============================================================================

import pathlib
import sys

KEYS = ("unit", "die_area", "utilization", "cells", "nets", "routed_nets",
        "design_is_routed", "drc_violations", "runtime")
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def read_summary(path):
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if "=" not in line:
            raise ValueError(f"{path}:{number}: unparsed line: {line!r}")
        key, value = line.split("=", 1)
        values[key] = value
    return values


def check_unit(values):
    faults = []
    if int(values["routed_nets"]) != int(values["nets"]):
        faults.append(f"{int(values['nets']) - int(values['routed_nets'])} nets not routed")
    if values["design_is_routed"] != "1":
        faults.append("design not routed")
    if int(values["drc_violations"]) != 0:
        faults.append(f"{values['drc_violations']} DRC violations")
    for corner in CORNERS:
        for check in CHECKS:
            slack = float(values[f"slack.{corner}.{check}"])
            if slack < 0:
                faults.append(f"{check} slack {slack} ps at {corner}")
    return faults


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: summary.py PNR_DIR UNIT..")
    pnr_dir = pathlib.Path(sys.argv[1])
    failures = []
    rows = []

    for unit in sys.argv[2:]:
        path = pnr_dir / unit / "summary.txt"
        if not path.is_file():
            failures.append(f"{unit}: missing {path}")
            continue
        try:
            values = read_summary(path)
            slack_keys = [f"slack.{corner}.{check}" for corner in CORNERS for check in CHECKS]
            absent = [key for key in KEYS + tuple(slack_keys) if key not in values]
            if absent:
                failures.append(f"{unit}: summary lacks {', '.join(absent)}")
                continue
            faults = check_unit(values)
        except ValueError as error:
            failures.append(f"{unit}: {error}")
            continue
        failures.extend(f"{unit}: {fault}" for fault in faults)
        rows.append([unit, values["die_area"], values["utilization"], values["cells"],
                     f"{values['routed_nets']}/{values['nets']}", values["drc_violations"]]
                    + [values[key] for key in slack_keys] + [values["runtime"]])

    header = ["unit", "die um2", "util %", "cells", "routed", "DRC", "WC setup", "WC hold",
              "BC setup", "BC hold", "time s"]
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).rjust(width) for cell, width in zip(row, widths)))

    if failures:
        for failure in failures:
            print(f"error: {failure}", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
