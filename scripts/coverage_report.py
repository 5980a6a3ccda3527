#!/usr/bin/env python3
"""Merge the Verilator coverage of the testbench runs and report it per RTL unit.

  coverage_report.py --out FOLDER [--min PERCENT] [--bins] RUN_FOLDER...

Every coverage.dat below the run folders is merged into FOLDER/merged.dat, the sources
are annotated into FOLDER/annotated, and the table of lines and branches per folder of
rtl/ is printed and written to FOLDER/summary.txt with the covergroup bins and their
counts. Exclusions come from scripts/coverage_exclusions.txt, each with its reason. With
--min the exit code is 1 when a unit has fewer lines or branches covered than PERCENT.
With --bins it is 1 when no covergroup bin was read, or a bin or cover property was
never hit and is not listed in the exclusions as a known hole.
"""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
EXCLUSIONS = Path(__file__).resolve().parent / "coverage_exclusions.txt"
POINT = re.compile(r"^C '(?P<key>.*)' (?P<count>\d+)$")


def read_exclusions():
    rules = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3 or parts[1] not in ("all", "lines", "branches", "bin", "cover"):
            raise SystemExit(f"{EXCLUSIONS.name}:{number}: expected PATTERN all|lines|branches|bin|cover REASON")
        rules.append((parts[0], parts[1]))
    return rules


def excused(rules, name, kind):
    return any(what == kind and fnmatch.fnmatch(name, pattern) for pattern, what in rules)


def excluded(rules, path, line, kind):
    for pattern, what in rules:
        file_pattern, _, lines = pattern.partition(":")
        if not fnmatch.fnmatch(path, file_pattern) or what not in ("all", kind):
            continue
        if not lines:
            return True
        first, _, last = lines.partition("-")
        if int(first) <= line <= int(last or first):
            return True
    return False


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def relative(path):
    """Path from the repository root, also for runs made in a copy of the tree."""
    try:
        inside = str(Path(path).resolve().relative_to(ROOT))
        if inside.startswith(("rtl/", "dv/")):
            return inside
    except ValueError:
        pass
    match = re.match(r"^(?:.*?/)?((?:rtl|dv)/.*)$", path)
    return match.group(1) if match else path


def read_points(merged):
    """Points of the merged file, summed over instances: (file, line, column, kind) -> (count, lines),
    and the covergroup bins by name -> count."""
    points = {}
    bins = {}
    covers = {}
    for raw in merged.read_text(encoding="latin-1").splitlines():
        if not raw.startswith("C "):
            continue
        match = POINT.match(raw)
        if not match:
            raise SystemExit(f"{merged}: unparsed line {raw[:80]!r}")
        fields = dict(part.split("\x02", 1) for part in match["key"].split("\x01") if "\x02" in part)
        if fields.get("t") == "covergroup":
            if "h" not in fields:
                raise SystemExit(f"{merged}: covergroup point without a name {raw[:80]!r}")
            bins[fields["h"]] = bins.get(fields["h"], 0) + int(match["count"])
            continue
        if fields.get("page", "").startswith("v_user"):
            name = re.sub(r"^.*?\.u_", "u_", fields.get("h", "")) + "." + fields.get("o", "")
            covers[name] = covers.get(name, 0) + int(match["count"])
            continue
        if "f" not in fields or "l" not in fields:
            raise SystemExit(f"{merged}: point without a file or line {raw[:80]!r}")
        key = (relative(fields["f"]), int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
        count, lines = points.get(key, (0, set()))
        points[key] = (count + int(match["count"]), lines | line_set(fields.get("S", "")))
    return points, bins, covers


def unit_of(path):
    parts = Path(path).parts
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else None


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--out", required=True)
    parser.add_argument("--min", type=float, help="lowest share of lines and of branches per unit, in percent")
    parser.add_argument("--bins", action="store_true", help="fail on a missing or empty covergroup bin or cover property")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    data = sorted(str(path) for run in args.runs for path in Path(run).rglob("coverage.dat"))
    if not data:
        print("coverage: no coverage.dat in the run folders")
        return 1
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + data, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)], check=True,
                   stdout=subprocess.DEVNULL)

    rules = read_exclusions()
    points, bins, covers = read_points(merged)
    lines = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    dropped = defaultdict(lambda: [0, 0])
    for (path, line, _, kind), (count, covered_lines) in points.items():
        unit = unit_of(path)
        for number in covered_lines:
            if unit is None or excluded(rules, path, number, "lines"):
                dropped[path][0] += 1
                continue
            lines[unit][(path, number)] = lines[unit].get((path, number), False) or count > 0
        if kind != "block":
            if unit is None or excluded(rules, path, line, "branches"):
                dropped[path][1] += 1
                continue
            branches[unit][0] += count > 0
            branches[unit][1] += 1

    rows = [f"{'unit':8} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}"]
    low = []
    totals = [0, 0, 0, 0]
    # a folder whose files are all excluded has no points at all
    folders = {path.parent.name for path in (ROOT / "rtl").glob("*/*.v")
               if not excluded(rules, str(path.relative_to(ROOT)), 0, "all")}
    for unit in sorted(folders - set(lines) - set(branches)):
        rows.append(f"{unit:8} {'no line or branch points':>44}")
        low.append(unit)
    for unit in sorted(set(lines) | set(branches)):
        hit = sum(lines[unit].values())
        total = len(lines[unit])
        branch_hit, branch_total = branches[unit]
        totals = [a + b for a, b in zip(totals, (hit, total, branch_hit, branch_total))]
        if args.min is not None and (100 * hit < args.min * total or 100 * branch_hit < args.min * branch_total):
            low.append(unit)
        rows.append(f"{unit:8} {hit:>7} / {total:<5} {100 * hit / max(total, 1):6.1f} "
                    f"{branch_hit:>7} / {branch_total:<5} {100 * branch_hit / max(branch_total, 1):6.1f}")
    rows.append(f"{'all':8} {totals[0]:>7} / {totals[1]:<5} {100 * totals[0] / max(totals[1], 1):6.1f} "
                f"{totals[2]:>7} / {totals[3]:<5} {100 * totals[2] / max(totals[3], 1):6.1f}")
    rows.append("")
    rows.append(f"{len(data)} runs merged; excluded (points of lines, branches):")
    for path in sorted(dropped):
        rows.append(f"  {path}: {dropped[path][0]}, {dropped[path][1]}")
    rows.append("")
    rows.append(f"covergroup bins: {sum(1 for count in bins.values() if count)} of {len(bins)} hit")
    for name in sorted(bins):
        rows.append(f"  {name:48} {bins[name]:>8}{'' if bins[name] else '  empty'}")
    rows.append("")
    rows.append(f"cover properties: {sum(1 for count in covers.values() if count)} of {len(covers)} hit")
    for name in sorted(covers):
        rows.append(f"  {name:48} {covers[name]:>8}{'' if covers[name] else '  never'}")
    missing = []
    if args.bins:
        if not bins:
            missing.append("no covergroup bins were read")
        holes = [f"bin {name}" for name in sorted(bins) if not bins[name] and excused(rules, name, "bin")]
        holes += [f"cover property {name}" for name in sorted(covers) if not covers[name] and excused(rules, name, "cover")]
        missing += [f"bin {name} empty" for name in sorted(bins) if not bins[name] and not excused(rules, name, "bin")]
        missing += [f"cover property {name} never hit" for name in sorted(covers)
                    if not covers[name] and not excused(rules, name, "cover")]
        rows.append("")
        rows.append(f"cover points missed and listed as known holes: {len(holes)}")
        rows += [f"  {text}" for text in holes]
        rows.append(f"cover points missed: {len(missing)}")
        rows += [f"  {text}" for text in missing]
    if args.min is not None:
        rows.append("")
        rows.append(f"units under {args.min:g} % of lines or branches: {', '.join(low) if low else 'none'}")
    text = "\n".join(rows) + "\n"
    (out / "summary.txt").write_text(text)
    print(text, end="")

    uncovered = sorted(key for unit in lines for key, hit in lines[unit].items() if not hit)
    (out / "uncovered_lines.txt").write_text("".join(f"{path}:{number}\n" for path, number in uncovered))
    return 1 if low or missing else 0


if __name__ == "__main__":
    sys.exit(main())
