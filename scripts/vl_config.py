#!/usr/bin/env python3
"""Write the Verilator control file of a testbench build.

  vl_config.py OUTPUT [--public-except MODULE,...] SOURCE...

With --public-except, every module of the sources is made public for cocotb but the
modules named. Every file that scripts/coverage_exclusions.txt excludes whole gets no
coverage counters, so that the build does not spend its time on points that the
report drops.
"""

import argparse
import re
import sys
from pathlib import Path

EXCLUSIONS = Path(__file__).resolve().parent / "coverage_exclusions.txt"
MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)


def whole_files():
    patterns = []
    for line in EXCLUSIONS.read_text().splitlines():
        parts = line.split(None, 2)
        if line.startswith("#") or len(parts) < 3:
            continue
        if parts[1] == "all" and ":" not in parts[0]:
            patterns.append(parts[0])
    return patterns


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--public-except")
    parser.add_argument("sources", nargs="*")
    args = parser.parse_intermixed_args()

    lines = ["`verilator_config", ""]
    if args.public_except is not None:
        private = set(filter(None, args.public_except.split(",")))
        modules = set()
        for source in args.sources:
            path = Path(source)
            if path.is_file():
                modules.update(MODULE.findall(path.read_text(errors="replace")))
        # the module that clears the top's inputs
        modules.add("npl_vl_zero_inputs")
        lines += [f'public_flat_rw -module "{name}" -var "*"' for name in sorted(modules - private)]
        lines.append("")
    lines += [f'coverage_off -file "*{pattern}"' for pattern in whole_files()]
    Path(args.output).write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
