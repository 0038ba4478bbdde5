#!/usr/bin/env python3
"""Print one line per laid-out unit and fail on a missing report, an unparsed line or a violation."""

import json
import re
import sys
from pathlib import Path

LINE_FORMS = {
    "cells": re.compile(r"cells (\d+) area ([\d.]+)$"),
    "parasitics": re.compile(r"parasitics (extracted)$"),
    "unrouted": re.compile(r"unrouted (\d+)$"),
    "corner": re.compile(r"corner (\w+) setup (-?[\d.]+|INF) hold (-?[\d.]+|INF)$"),
}
CORNERS = ["WC", "BC"]


def read_run(report_dir):
    unit = report_dir.parent.name + (" reduced" if "pnr-reduced" in str(report_dir) else "")
    check = report_dir / "pnr_check.rpt"
    stop = report_dir / "pnr_stop.rpt"
    route = Path(str(report_dir).replace("/reports/", "/logs/")) / "5_2_route.json"
    if not check.exists() and stop.exists():
        return unit, None, "not laid out, " + stop.read_text().strip()
    if not check.exists():
        return unit, None, f"{check} missing, the run did not finish"
    if not route.exists():
        return unit, None, f"{route} missing"
    figures = {"corners": {}}
    for line in check.read_text().splitlines():
        for kind, form in LINE_FORMS.items():
            match = form.match(line.strip())
            if match:
                break
        else:
            return unit, None, f"unparsed line in {check}: {line!r}"
        if kind == "cells":
            figures["cells"], figures["area"] = int(match[1]), float(match[2])
        elif kind == "parasitics":
            figures["parasitics"] = match[1]
        elif kind == "unrouted":
            figures["unrouted"] = int(match[1])
        else:
            if "INF" in (match[2], match[3]):
                return unit, None, f"corner {match[1]} has no constrained path in {check}"
            figures["corners"][match[1]] = (float(match[2]), float(match[3]))
    metrics = json.loads(route.read_text())
    if "detailedroute__route__drc_errors" not in metrics:
        return unit, None, f"no DRC count in {route}"
    figures["drc"] = int(metrics["detailedroute__route__drc_errors"])
    missing = [c for c in CORNERS if c not in figures["corners"]] + \
        [k for k in ("cells", "parasitics", "unrouted") if k not in figures]
    if missing:
        return unit, None, f"{check} lacks {', '.join(missing)}"
    return unit, figures, None


def main():
    failed = False
    print("%-22s %9s %11s %6s %5s %9s %9s %9s %9s  %s" % (
        "unit", "cells", "area_um2", "unrtd", "drc", "WC_setup", "WC_hold", "BC_setup", "BC_hold", "result"))
    for arg in sys.argv[1:]:
        unit, figures, error = read_run(Path(arg))
        if error:
            print(f"{unit:22s} FAIL {error}")
            failed = True
            continue
        slacks = [figures["corners"][c][i] for c in CORNERS for i in (0, 1)]
        clean = figures["unrouted"] == 0 and figures["drc"] == 0 and min(slacks) >= 0
        failed |= not clean
        print("%-22s %9d %11.1f %6d %5d %9.1f %9.1f %9.1f %9.1f  %s" % (
            unit, figures["cells"], figures["area"], figures["unrouted"], figures["drc"], *slacks,
            "clean" if clean else "FAIL"))
    if len(sys.argv) < 2:
        print("pnr: no run named")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
