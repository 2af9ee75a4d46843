#!/usr/bin/env python3
"""Print the layout figures of one or more modules from build/pnr/<module>."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")


class ReportError(Exception):
    pass


def read_json(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise ReportError(f"{path}: {error}") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def module_figures(work):
    module = work.name
    logs = work / "logs" / "ihp-sg13g2" / module / "base"
    reports = work / "reports" / "ihp-sg13g2" / module / "base"

    finish_path = logs / "6_report.json"
    finish = read_json(finish_path)
    route_path = logs / "5_2_route.json"
    route = read_json(route_path)

    figures = {
        "module": module,
        "macros": metric(finish, "finish__design__instance__count__macros", finish_path),
        "area": metric(finish, "finish__design__instance__area", finish_path),
        "util": metric(finish, "finish__design__instance__utilization", finish_path),
        "drc": metric(route, "detailedroute__route__drc_errors", route_path),
        "antenna": metric(route, "detailedroute__antenna__violating__nets", route_path),
    }

    # Slack per corner and the unrouted count come from syn/pnr_corners.tcl
    corners_path = reports / "6_corners.rpt"
    try:
        lines = corners_path.read_text().splitlines()
    except OSError as error:
        raise ReportError(f"{corners_path}: {error}") from error
    for line in lines:
        match = re.fullmatch(r"(\w+) (setup|hold) worst_slack_ns (-?[0-9.]+)", line)
        if match:
            figures[f"{match[2]}_{match[1]}"] = float(match[3])
            continue
        match = re.fullmatch(r"unrouted_nets ([0-9]+)", line)
        if match:
            figures["unrouted"] = int(match[1])
            continue
        match = re.fullmatch(r"logic_cells ([0-9]+)", line)
        if match:
            figures["cells"] = int(match[1])
            continue
        raise ReportError(f"{corners_path}: cannot parse '{line}'")
    wanted = [f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")]
    for key in wanted + ["unrouted", "cells"]:
        if key not in figures:
            raise ReportError(f"{corners_path}: no {key.replace('_', ' at ')}")

    slacks = [figures[key] for key in wanted]
    figures["met"] = (min(slacks) >= 0 and figures["drc"] == 0 and figures["antenna"] == 0
                      and figures["unrouted"] == 0)
    return figures


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: pnr_report.py build/pnr/<module> ...")

    header = ("module", "cells", "macros", "area_um2", "util", "setup_slow", "hold_slow",
              "setup_fast", "hold_fast", "drc", "antenna", "unrouted", "result")
    print(("{:<16}" + " {:>10}" * (len(header) - 1)).format(*header))
    status = 0
    for work in sys.argv[1:]:
        try:
            f = module_figures(Path(work).resolve())
        except ReportError as error:
            print(f"{Path(work).name:<16} missing or unparsable report: {error}")
            status = 1
            continue
        print(f"{f['module']:<16} {f['cells']:>10} {f['macros']:>10} {f['area']:>10.0f} "
              f"{f['util']:>10.3f} {f['setup_slow']:>10.3f} {f['hold_slow']:>10.3f} "
              f"{f['setup_fast']:>10.3f} {f['hold_fast']:>10.3f} {f['drc']:>10} {f['antenna']:>10} "
              f"{f['unrouted']:>10} {'met' if f['met'] else 'failed':>10}")
        if not f["met"] and status == 0:
            status = 2
    sys.exit(status)


if __name__ == "__main__":
    main()
