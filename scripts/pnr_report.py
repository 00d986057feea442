#!/usr/bin/env python3
"""Print the figures of the routed units from the layout flow's reports."""

import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")


class MissingReport(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise MissingReport(f"{path} is missing")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise MissingReport(f"{path} has no {key}")
    return metrics[key]


def read_corners(path):
    if not path.is_file():
        raise MissingReport(f"{path} is missing")
    values = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 3 and words[0] in ("setup_slack", "hold_slack"):
            values[(words[0], words[1])] = float(words[2])
        elif len(words) == 2 and words[0] in ("signal_nets", "unrouted_nets"):
            values[words[0]] = int(words[1])
        else:
            raise MissingReport(f"{path}: unparsed line '{line}'")
    needed = [(kind, corner) for kind in ("setup_slack", "hold_slack") for corner in CORNERS]
    needed += ["signal_nets", "unrouted_nets"]
    for key in needed:
        if key not in values:
            raise MissingReport(f"{path} has no {key}")
    return values


def drc_count(path):
    if not path.is_file():
        raise MissingReport(f"{path} is missing")
    return sum(1 for line in path.read_text().splitlines() if re.match(r"\s*violation type", line))


def unit_row(build, unit):
    base = build / unit
    logs = base / "logs" / PLATFORM / unit / "base"
    reports = base / "reports" / PLATFORM / unit / "base"

    finish_path = logs / "6_report.json"
    finish = read_json(finish_path)
    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    corners = read_corners(reports / "6_corners.rpt")

    drc_metric = metric(route, "detailedroute__route__drc_errors", route_path)
    drc_listed = drc_count(reports / "5_route_drc.rpt")
    if drc_metric != drc_listed:
        raise MissingReport(f"{unit}: router counted {drc_metric} violations, its report lists {drc_listed}")

    row = {
        "cells": metric(finish, "finish__design__instance__count__stdcell", finish_path),
        "area": metric(finish, "finish__design__instance__area", finish_path),
        "macros": metric(finish, "finish__design__instance__count__macros", finish_path),
        "drc": drc_metric,
        "unrouted": corners["unrouted_nets"],
    }
    for corner in CORNERS:
        row[f"setup_{corner}"] = corners[("setup_slack", corner)]
        row[f"hold_{corner}"] = corners[("hold_slack", corner)]
    slacks = [row[f"{kind}_{corner}"] for kind in ("setup", "hold") for corner in CORNERS]
    row["pass"] = row["drc"] == 0 and row["unrouted"] == 0 and min(slacks) >= 0
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py BUILD_DIR UNIT..")
    build = Path(sys.argv[1])
    header = ("unit", "cells", "area um2", "macros", "setup slow", "setup fast",
              "hold slow", "hold fast", "drc", "unrouted", "result")
    print("{:<16}{:>9}{:>12}{:>8}{:>12}{:>12}{:>11}{:>11}{:>6}{:>10}  {}".format(*header))
    failed = []
    for unit in sys.argv[2:]:
        try:
            row = unit_row(build, unit)
        except (MissingReport, ValueError) as error:
            print(f"{unit:<16}FAIL {error}")
            failed.append(unit)
            continue
        result = "pass" if row["pass"] else "FAIL"
        if not row["pass"]:
            failed.append(unit)
        print(f"{unit:<16}{row['cells']:>9,}{row['area']:>12,.0f}{row['macros']:>8}"
              f"{row['setup_slow']:>12.3f}{row['setup_fast']:>12.3f}"
              f"{row['hold_slow']:>11.3f}{row['hold_fast']:>11.3f}"
              f"{row['drc']:>6}{row['unrouted']:>10}  {result}")
    print(f"{len(sys.argv) - 2 - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
