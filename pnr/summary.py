#!/usr/bin/env python3
# =============================================================================
# summary.py: table and pass check of the layout runs
# =============================================================================

import pathlib
import sys

KEYS = ("unit", "die_area", "utilization", "cells", "hold_buffers", "nets", "routed_nets",
        "design_is_routed", "drc_violations", "clocks", "crossing.bounds",
        "crossing.unbounded", "runtime")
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


def crossing_bounds(values):
    """Paths and worst slack of each crossing bound, by its path group."""
    bounds = {}
    for key, value in values.items():
        parts = key.split(".")
        if parts[0] != "crossing" or len(parts) < 3:
            continue
        bound = bounds.setdefault(parts[1], {})
        if parts[2:] == ["paths"]:
            bound["paths"] = int(value)
        elif len(parts) == 4 and parts[2] == "slack" and parts[3] in CORNERS:
            bound[parts[3]] = None if value == "none" else float(value)
        else:
            raise ValueError(f"unknown crossing key {key}")
    if len(bounds) != int(values["crossing.bounds"]):
        raise ValueError(f"{values['crossing.bounds']} crossing bounds named, "
                         f"{len(bounds)} given")
    for name, bound in bounds.items():
        absent = [key for key in ("paths",) + CORNERS if key not in bound]
        if absent:
            raise ValueError(f"crossing bound {name} lacks {', '.join(absent)}")
    return bounds


def check_unit(values, bounds):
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

    # A unit with more than one clock must bound every crossing path
    if int(values["clocks"]) > 1 and not bounds:
        faults.append("no crossing bound")
    if int(values["crossing.unbounded"]) != 0:
        faults.append(f"{values['crossing.unbounded']} crossing ends without a bound")
    for name, bound in bounds.items():
        if bound["paths"] == 0:
            faults.append(f"crossing bound {name} times no path")
        for corner in CORNERS:
            if bound[corner] is not None and bound[corner] < 0:
                faults.append(f"crossing bound {name} slack {bound[corner]} ps at {corner}")
    return faults


def crossing_columns(bounds):
    """Paths and worst slack at each corner over all crossing bounds."""
    if not bounds:
        return ["-"] * (1 + len(CORNERS))
    columns = [str(sum(bound["paths"] for bound in bounds.values()))]
    for corner in CORNERS:
        slacks = [bound[corner] for bound in bounds.values() if bound[corner] is not None]
        columns.append(f"{min(slacks):.1f}" if slacks else "-")
    return columns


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
            bounds = crossing_bounds(values)
            faults = check_unit(values, bounds)
        except ValueError as error:
            failures.append(f"{unit}: {error}")
            continue
        failures.extend(f"{unit}: {fault}" for fault in faults)
        rows.append([unit, values["die_area"], values["utilization"], values["cells"],
                     values["hold_buffers"],
                     f"{values['routed_nets']}/{values['nets']}", values["drc_violations"]]
                    + [values[key] for key in slack_keys] + crossing_columns(bounds)
                    + [values["runtime"]])

    header = ["unit", "die um2", "util %", "cells", "hold bufs", "routed", "DRC", "WC setup", "WC hold",
              "BC setup", "BC hold", "crossings", "WC cross", "BC cross", "time s"]
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).rjust(width) for cell, width in zip(row, widths)))

    if failures:
        for failure in failures:
            print(f"error: {failure}", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
