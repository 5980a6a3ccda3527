#!/usr/bin/env python3
"""Read the reports of one layout into the table of results.

  layout_report.py LAYOUT_FOLDER DESIGN

Prints the table in reStructuredText and exits 1 if a figure is out of bounds, or if a
report, or a line of it, is missing or cannot be read.
"""
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CORNER_LINE = re.compile(r"^corner (\S+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$")


class ReportError(Exception):
    pass


def read_json(path, keys):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    data = json.loads(path.read_text())
    missing = [key for key in keys if key not in data]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return {key: float(data[key]) for key in keys}


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    corners = {}
    for line in path.read_text().splitlines():
        match = CORNER_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: cannot read '{line}'")
        corners[match.group(1)] = [float(value) for value in match.groups()[1:]]
    missing = [corner for corner in CORNERS if corner not in corners]
    if missing:
        raise ReportError(f"{path}: no corner {', '.join(missing)}")
    return corners


def read_drc(folder):
    databases = sorted(folder.glob("*.lyrdb"))
    if not databases:
        raise ReportError(f"{folder}: no DRC database")
    count = 0
    for database in databases:
        text = database.read_text()
        if "<report-database>" not in text:
            raise ReportError(f"{database}: not a result database")
        count += text.count("<item>")
    return count


def read_lvs(folder):
    logs = sorted(folder.glob("*.log"))
    if not logs:
        raise ReportError(f"{folder}: no LVS log")
    text = "\n".join(log.read_text(errors="replace") for log in logs)
    if "Congratulations! Netlists match." in text:
        return "match"
    if "Netlists don't match" in text:
        return "no match"
    raise ReportError(f"{folder}: no LVS verdict")


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__.strip())
    folder, design = Path(sys.argv[1]), sys.argv[2]
    logs = folder / "logs" / "ihp-sg13g2" / design / "base"
    reports = folder / "reports" / "ihp-sg13g2" / design / "base"
    try:
        final = read_json(logs / "6_report.json", [
            "finish__design__instance__count__stdcell",
            "finish__design__instance__count__macros",
            "finish__design__instance__area",
            "finish__design__core__area",
            "finish__design__die__area",
            "finish__design__instance__utilization"])
        route = read_json(logs / "5_2_route.json", [
            "detailedroute__route__drc_errors",
            "detailedroute__antenna__violating__nets"])
        corners = read_corners(reports / "6_corners.txt")
        drc = read_drc(folder / "drc")
        lvs = read_lvs(folder / "lvs")
    except (ReportError, ValueError) as error:
        sys.exit(f"layout_report: {error}")

    slow, fast = corners["slow"], corners["fast"]
    rows = [
        ("Setup worst slack, slow corner (ns)", f"{slow[0]:.3f}", slow[0] >= 0),
        ("Setup total negative slack, slow corner (ns)", f"{slow[1]:.3f}", slow[1] >= 0),
        ("Setup worst slack, fast corner (ns)", f"{fast[0]:.3f}", fast[0] >= 0),
        ("Hold worst slack, slow corner (ns)", f"{slow[2]:.3f}", slow[2] >= 0),
        ("Hold worst slack, fast corner (ns)", f"{fast[2]:.3f}", fast[2] >= 0),
        ("Hold total negative slack, fast corner (ns)", f"{fast[3]:.3f}", fast[3] >= 0),
        ("Standard cells", f"{final['finish__design__instance__count__stdcell']:,.0f}", True),
        ("SRAM macros", f"{final['finish__design__instance__count__macros']:.0f}", True),
        ("Cell and macro area (mm2)", f"{final['finish__design__instance__area'] / 1e6:.3f}", True),
        ("Die area (mm2)", f"{final['finish__design__die__area'] / 1e6:.3f}", True),
        ("Core utilization (%)", f"{100 * final['finish__design__instance__utilization']:.1f}", True),
        ("Router DRC violations", f"{route['detailedroute__route__drc_errors']:.0f}",
         route["detailedroute__route__drc_errors"] == 0),
        ("Antenna nets", f"{route['detailedroute__antenna__violating__nets']:.0f}",
         route["detailedroute__antenna__violating__nets"] == 0),
        ("PDK DRC violations", str(drc), drc == 0),
        ("PDK LVS", lvs, lvs == "match"),
    ]
    width = max(len(name) for name, _, _ in rows)
    value_width = max(len("Result"), max(len(value) for _, value, _ in rows))
    rule = f"{'=' * width} {'=' * value_width}"
    print(rule)
    print(f"{'Figure':<{width}} {'Result':<{value_width}}")
    print(rule)
    for name, value, _ in rows:
        print(f"{name:<{width}} {value:<{value_width}}")
    print(rule)
    failed = [name for name, _, good in rows if not good]
    if failed:
        sys.exit("layout_report: out of bounds: " + "; ".join(failed))


if __name__ == "__main__":
    main()
