#!/usr/bin/env python3
"""Table of layout results, one row per design.

  layout_report.py [--signoff] LAYOUT_FOLDER...

Each folder is build/layout/<design>. With --signoff the kit's DRC and LVS results are
read as well. Exits 1 if a figure is out of bounds, if a port lacks a minimum or maximum
delay, if the clock is not the stated one, or if a report, or a line of it, is missing or
cannot be read.
"""
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold", "recovery", "removal")
CORNER_LINE = re.compile(r"^corner (\S+) " + " ".join(rf"{check}_ws (\S+) {check}_tns (\S+)" for check in CHECKS) + "$")
FINAL_KEYS = {
    "area": "finish__design__instance__area",
    "die": "finish__design__die__area",
    "utilization": "finish__design__instance__utilization",
    "cells": "finish__design__instance__count__stdcell",
    "macros": "finish__design__instance__count__macros",
}
ROUTE_KEYS = {
    "drc": "detailedroute__route__drc_errors",
    "antenna": "detailedroute__antenna__violating__nets",
}


class ReportError(Exception):
    pass


def read_json(path, keys):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    data = json.loads(path.read_text())
    missing = [key for key in keys.values() if key not in data]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return {name: float(data[key]) for name, key in keys.items()}


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    corners = {}
    for line in path.read_text().splitlines():
        match = CORNER_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: cannot read '{line}'")
        values = match.groups()[1:]
        figures = {}
        for index, check in enumerate(CHECKS):
            worst, total = values[2 * index], values[2 * index + 1]
            if worst == "none":
                raise ReportError(f"{path}: no {check} check at corner {match.group(1)}")
            figures[check] = (float(worst), float(total))
        corners[match.group(1)] = figures
    missing = [corner for corner in CORNERS if corner not in corners]
    if missing:
        raise ReportError(f"{path}: no corner {', '.join(missing)}")
    return corners


def read_unrouted(path):
    """Signal nets of two or more pins that the final DEF gives no wire."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    nets = unrouted = 0
    declared = None
    statement = []
    with path.open() as lines:
        for line in lines:
            words = line.split()
            if declared is None:
                if words[:1] == ["NETS"]:
                    declared = int(words[1])
                continue
            if words[:2] == ["END", "NETS"]:
                break
            statement += words
            if not words or words[-1] != ";":
                continue
            wired = any(word in statement for word in ("ROUTED", "FIXED", "COVER"))
            use = statement[statement.index("USE") + 1] if "USE" in statement else "SIGNAL"
            if use in ("SIGNAL", "CLOCK", "RESET", "SCAN", "TIEOFF") and not wired and statement.count("(") >= 2:
                unrouted += 1
            nets += 1
            statement = []
    if declared is None or nets != declared:
        raise ReportError(f"{path}: NETS section declares {declared} nets, {nets} read")
    return unrouted


def read_stated_clock():
    """Period and uncertainty of the clock as the constraints state them."""
    text = (Path(__file__).parent / "npl_clock.sdc").read_text()
    values = dict(re.findall(r"^set (clock_period|clock_uncertainty) (\S+)$", text, re.M))
    if len(values) != 2:
        raise ReportError("npl_clock.sdc: no clock_period or clock_uncertainty")
    return float(values["clock_period"]), float(values["clock_uncertainty"])


def read_pins(path):
    """Signal ports of the final DEF by direction."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    # the PINS section comes ahead of the components and nets, so the file is read up to its end only
    section = None
    with path.open() as lines:
        for line in lines:
            if section is None:
                if re.match(r"PINS \d+ ;", line):
                    section = []
                continue
            if line.startswith("END PINS"):
                break
            section.append(line)
        else:
            section = None
    if section is None:
        raise ReportError(f"{path}: no PINS section")
    pins = {}
    statements = [words.split() for words in "".join(section).split(";")]
    for words in statements:
        if not words or words[0] != "-":
            continue
        use = words[words.index("USE") + 1] if "USE" in words else "SIGNAL"
        if use in ("POWER", "GROUND"):
            continue
        direction = words[words.index("DIRECTION") + 1] if "DIRECTION" in words else None
        pins[words[1].replace("\\", "")] = direction
    if not pins:
        raise ReportError(f"{path}: no signal pins")
    return pins


def read_port_delays(sdc_path, pins, stated):
    """Ports without both a minimum and a maximum delay of their own direction, and the clock
    as the final SDC gives it."""
    if not sdc_path.is_file():
        raise ReportError(f"{sdc_path}: missing")
    text = sdc_path.read_text()
    clocks = re.findall(r"^create_clock .*-period (\S+) \[get_ports \{([^}]*)\}\]$", text, re.M)
    uncertainty = re.findall(r"^set_clock_uncertainty (\S+) ", text, re.M)
    if len(clocks) != 1 or len(uncertainty) != 1:
        raise ReportError(f"{sdc_path}: not one clock with one uncertainty")
    period, clock_ports = float(clocks[0][0]), clocks[0][1].split()
    if abs(period - stated[0]) > 1e-4 or abs(float(uncertainty[0]) - stated[1]) > 1e-4:
        raise ReportError(f"{sdc_path}: clock {period} ns, uncertainty {uncertainty[0]} ns, "
                          f"not {stated[0]} and {stated[1]}")
    bounds = {}
    for kind, flags, names in re.findall(r"^set_(input|output)_delay (.*)\[get_ports \{([^}]*)\}\]$", text, re.M):
        words = flags.split()
        given = {bound for bound in ("min", "max") if f"-{bound}" in words} or {"min", "max"}
        for name in names.split():
            bounds.setdefault((name.replace("\\", ""), kind.upper()), set()).update(given)
    return sum(1 for name, direction in pins.items()
               if name not in clock_ports and bounds.get((name, direction), set()) != {"min", "max"})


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


def read_design(folder, signoff):
    design = folder.name
    logs = folder / "logs" / "ihp-sg13g2" / design / "base"
    reports = folder / "reports" / "ihp-sg13g2" / design / "base"
    results = folder / "results" / "ihp-sg13g2" / design / "base"
    final = read_json(logs / "6_report.json", FINAL_KEYS)
    route = read_json(logs / "5_2_route.json", ROUTE_KEYS)
    corners = read_corners(reports / "6_corners.txt")
    row = {"design": design.removeprefix("npl_")}
    for corner in CORNERS:
        for check in CHECKS:
            row[f"{corner} {check}"], row[f"{corner} {check} tns"] = corners[corner][check]
    row.update({
        "cells": final["cells"], "macros": final["macros"], "area": final["area"] / 1e6,
        "die": final["die"] / 1e6, "util": 100 * final["utilization"],
        "unrouted": read_unrouted(results / "6_final.def"),
        "undelayed": read_port_delays(results / "6_final.sdc", read_pins(results / "6_final.def"),
                                      read_stated_clock()),
        "drc": route["drc"], "antenna": route["antenna"],
    })
    failed = [f"{corner} {check}" for corner in CORNERS for check in CHECKS if row[f"{corner} {check}"] < 0]
    failed += [name for name in ("unrouted", "drc", "antenna", "undelayed") if row[name] != 0]
    if signoff:
        row["kit drc"] = read_drc(folder / "drc")
        row["lvs"] = read_lvs(folder / "lvs")
        failed += ["kit drc"] if row["kit drc"] else []
        failed += ["lvs"] if row["lvs"] != "match" else []
    return row, failed


COLUMNS = [
    ("design", "unit", "{}"),
    ("slow setup", "setup ws slow", "{:.3f}"), ("slow setup tns", "tns", "{:.3f}"),
    ("slow hold", "hold ws slow", "{:.3f}"), ("slow hold tns", "tns", "{:.3f}"),
    ("fast setup", "setup ws fast", "{:.3f}"), ("fast setup tns", "tns", "{:.3f}"),
    ("fast hold", "hold ws fast", "{:.3f}"), ("fast hold tns", "tns", "{:.3f}"),
    ("slow recovery", "recovery ws slow", "{:.3f}"), ("slow recovery tns", "tns", "{:.3f}"),
    ("fast removal", "removal ws fast", "{:.3f}"), ("fast removal tns", "tns", "{:.3f}"),
    ("cells", "cells", "{:.0f}"), ("macros", "macros", "{:.0f}"),
    ("area", "area mm2", "{:.3f}"), ("die", "die mm2", "{:.3f}"), ("util", "util %", "{:.1f}"),
    ("unrouted", "unrouted", "{:.0f}"), ("drc", "router drc", "{:.0f}"), ("antenna", "antenna", "{:.0f}"),
    ("undelayed", "ports w/o min, max", "{:.0f}"),
]
SIGNOFF_COLUMNS = [("kit drc", "kit drc", "{}"), ("lvs", "lvs", "{}")]


def main():
    arguments = sys.argv[1:]
    signoff = "--signoff" in arguments
    folders = [Path(word) for word in arguments if word != "--signoff"]
    if not folders:
        sys.exit(__doc__.strip())
    columns = COLUMNS + (SIGNOFF_COLUMNS if signoff else [])
    rows, problems = [], []
    for folder in folders:
        try:
            row, failed = read_design(folder, signoff)
        except (ReportError, ValueError) as error:
            problems.append(f"{folder.name}: {error}")
            continue
        rows.append(row)
        problems += [f"{folder.name}: {name} out of bounds" for name in failed]

    cells = [[title for _, title, _ in columns]]
    cells += [[form.format(row[key]) for key, _, form in columns] for row in rows]
    widths = [max(len(line[i]) for line in cells) for i in range(len(columns))]
    rule = " ".join("=" * width for width in widths)
    print(rule)
    for index, line in enumerate(cells):
        print(" ".join(f"{value:<{width}}" for value, width in zip(line, widths)).rstrip())
        if index == 0:
            print(rule)
    print(rule)
    if problems:
        sys.exit("layout_report: " + "; ".join(problems))


if __name__ == "__main__":
    main()
