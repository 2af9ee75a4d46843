#!/usr/bin/env python3
"""Print the layout figures of one or more modules from build/pnr/<module>."""

import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold", "recovery", "removal")
SLACK_LINE = r"(\w+) (setup|hold|recovery|removal) worst_slack_ns (-?[0-9]+\.[0-9]+) at (\S+)"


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
    endpoints = {}
    for line in lines:
        match = re.fullmatch(SLACK_LINE, line)
        if match:
            key = f"{match[2]}_{match[1]}"
            if key in figures:
                raise ReportError(f"{corners_path}: two lines of {match[2]} at {match[1]}")
            figures[key] = float(match[3])
            endpoints[key] = match[4]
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
    wanted = [f"{check}_{corner}" for corner in CORNERS for check in CHECKS]
    for key in wanted + ["unrouted", "cells"]:
        if key not in figures:
            raise ReportError(f"{corners_path}: no {key.replace('_', ' at ')}")

    figures["endpoints"] = endpoints

    # A slack printed as -0.000 is negative
    figures["met"] = (all(math.copysign(1.0, figures[key]) > 0 for key in wanted)
                      and figures["drc"] == 0 and figures["antenna"] == 0
                      and figures["unrouted"] == 0)
    return figures


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: pnr_report.py build/pnr/<module> ...")

    status = 0
    modules = []
    for work in sys.argv[1:]:
        try:
            modules.append(module_figures(Path(work).resolve()))
        except ReportError as error:
            print(f"{Path(work).name:<16} missing or unparsable report: {error}")
            status = 1

    # Size, routing and result
    header = ("module", "cells", "macros", "area_um2", "util", "drc", "antenna", "unrouted",
              "result")
    print(("{:<16}" + " {:>10}" * (len(header) - 1)).format(*header))
    for f in modules:
        print(f"{f['module']:<16} {f['cells']:>10} {f['macros']:>10} {f['area']:>10.0f} "
              f"{f['util']:>10.3f} {f['drc']:>10} {f['antenna']:>10} {f['unrouted']:>10} "
              f"{'met' if f['met'] else 'failed':>10}")
        if not f["met"] and status == 0:
            status = 2

    # Worst slack per corner, data paths and rst_n checks
    print()
    header = ("module", "corner") + tuple(f"{check}_ns" for check in CHECKS)
    print(("{:<16} {:<6}" + " {:>11}" * len(CHECKS)).format(*header))
    for f in modules:
        for corner in CORNERS:
            slacks = [f"{f[f'{check}_{corner}']:.3f}" for check in CHECKS]
            print(("{:<16} {:<6}" + " {:>11}" * len(CHECKS)).format(f["module"], corner, *slacks))

    # Endpoint of each worst path
    print()
    for f in modules:
        for corner in CORNERS:
            for check in CHECKS:
                key = f"{check}_{corner}"
                print(f"{f['module']:<16} {corner:<6} {check:<9} {f[key]:>8.3f}  "
                      f"{f['endpoints'][key]}")
    sys.exit(status)


if __name__ == "__main__":
    main()
