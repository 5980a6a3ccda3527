#!/usr/bin/env python3
"""Prove the slot rule of the scheduler by induction, one assertion of the wrapper at a time.

  formal_slot.py BUILD_FOLDER [JOBS [PATTERN]] [--slot LEN,SLOTS]

PATTERN, a regular expression, limits the run to the assertions whose names it matches.
--slot sets the fixed SLOT_LEN in cycles and SLOTS of both sessions (10156,5 unless given).

Every assertion of formal/npl_rrc_sched_formal.sv is checked in its own one-step induction,
with the assertions before it in GROUPS order assumed in the same cycle and the ones after
it assumed in the cycle before. Together with the base case this is the induction of all
of them at once, split so that each solver call stays small. Any result other than a pass,
a time-out included, fails the run.
"""

import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SOURCES = ["rtl/rrc/npl_rrc_pick.v", "rtl/rrc/npl_rrc_sched_time.v", "rtl/rrc/npl_rrc_sched_due.v", "rtl/rrc/npl_rrc_sched.v", "formal/npl_rrc_sched_formal.sv"]
TOP = "npl_rrc_sched_formal"
GROUPS = ["ctl", "cpy", "grd", "pln", "txp", "txz", "prp"]
SOLVER = "bitwuzla"
STEP_LIMIT = 600
LEAD_DEPTH = 3
BASE_DEPTH = 4
COVER_DEPTH = 34


def run(command, log, limit):
    """Run a command into a log file; returns (passed, seconds, last status line)."""
    start = time.monotonic()
    with open(log, "w") as out:
        try:
            result = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, timeout=limit, cwd=log.parent)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    seconds = time.monotonic() - start
    status = [line.strip() for line in open(log) if "Status:" in line]
    last = status[-1] if status else ("timed out" if code is None else f"exit {code}")
    return code == 0 and last.endswith("PASSED"), seconds, last


def yosys(script, log):
    with open(log, "w") as out:
        result = subprocess.run(["yosys", "-s", str(script)], stdout=out, stderr=subprocess.STDOUT,
                                cwd=log.parent, timeout=STEP_LIMIT)
    if result.returncode != 0:
        raise SystemExit(f"building the proof model failed, see {log}")


def build_base(folder, name, defines, remove_labels, covers=False):
    """Elaborate the wrapper into an RTLIL file ready for the per-assertion models."""
    define_args = " ".join(f"-D {d}" for d in defines + SLOT_DEFINES)
    files = " ".join(str(ROOT / f) for f in SOURCES)
    lines = [
        f"read_slang {define_args} --top {TOP} -I {ROOT / 'rtl/include'} {files}",
        f"prep -top {TOP}",
        "hierarchy -smtcheck",
        "memory_nordff",
        "async2sync",
        "chformal -assume -early",
        "formalff -setundef -clk2ff -ff2anyinit -hierarchy",
        "chformal -live -fair -remove" if covers else "chformal -live -fair -cover -remove",
        "setundef -undriven -anyseq",
        "opt -fast",
        "opt_clean",
    ]
    if remove_labels:
        lines.append("chformal -assert -remove " + " ".join(f"n:*{g}_*" for g in GROUPS))
    lines.append(f"write_rtlil {name}.il")
    script = folder / f"{name}.ys"
    script.write_text("\n".join(lines) + "\n")
    yosys(script, folder / f"{name}.ylog")
    return folder / f"{name}.il"


def assertion_names(il):
    names = re.findall(r"^\s*cell \$assert \\(\S+)$", il.read_text(), re.M)
    unknown = [n for n in names if not any(f"{g}_" in n for g in GROUPS)]
    if unknown:
        raise SystemExit(f"assertions outside the groups: {unknown}")
    return sorted(names, key=lambda n: next(i for i, g in enumerate(GROUPS) if f"{g}_" in n))


def pattern(name):
    return "n:" + re.sub(r"[\[\]]", "?", name)


def model(folder, base, tag, before, after):
    lines = [f"read_rtlil {base}"]
    if before:
        lines.append("chformal -assert2assume " + " ".join(pattern(n) for n in before))
    if after:
        lines.append("chformal -assert2assume " + " ".join(pattern(n) for n in after))
        lines.append("chformal -assume -delay 1 " + " ".join(pattern(n) for n in after))
    lines += ["delete */t:$print", "formalff -assume", "dffunmap", f"write_smt2 -wires {tag}.smt2"]
    script = folder / f"{tag}.ys"
    script.write_text("\n".join(lines) + "\n")
    yosys(script, folder / f"{tag}.ylog")
    return folder / f"{tag}.smt2"


def smtbmc(smt2, log, depth, induction, cover=False):
    command = ["yosys-smtbmc", "-s", SOLVER, "--presat", "--unroll", "--noprogress", "-t", str(depth)]
    if induction:
        command.append("-i")
    if cover:
        command.append("-c")
    return run(command + [str(smt2)], log, STEP_LIMIT)


def check_one(folder, base, names, index):
    name = names[index]
    tag = f"step_{index:02d}"
    smt2 = model(folder, base, tag, names[:index], names[index + 1:])
    return (name, "induction 1") + smtbmc(smt2, folder / f"{tag}.log", 1, True)


SLOT_DEFINES = []


def main():
    args = sys.argv[1:]
    if "--slot" in args:
        at = args.index("--slot")
        length, slots = args[at + 1].split(",")
        SLOT_DEFINES.extend([f"NPL_SLOT_LEN={int(length)}", f"NPL_SLOTS={int(slots)}"])
        del args[at:at + 2]
    folder = Path(args[0]).resolve()
    jobs = int(args[1]) if len(args) > 1 else 2
    only = re.compile(args[2]) if len(args) > 2 else None
    folder.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()

    base = build_base(folder, "slot", [], False)
    names = assertion_names(base)
    lead = build_base(folder, "lead", ["NPL_SLOT_LEAD"], True)
    reach = build_base(folder, "reach", [], True, covers=True)

    checks = []
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        # base case of every assertion, and the frame lengths that the slot proof assumes
        futures = [pool.submit(lambda: ("all", f"bmc {BASE_DEPTH}") +
                               smtbmc(model(folder, base, "base", [], []), folder / "base.log", BASE_DEPTH, False))]
        lead_smt2 = model(folder, lead, "lead", [], [])
        futures.append(pool.submit(lambda: ("lead and STS tail held", f"bmc {LEAD_DEPTH + 1}") +
                                   smtbmc(lead_smt2, folder / "lead_base.log", LEAD_DEPTH + 1, False)))
        futures.append(pool.submit(lambda: ("lead and STS tail held", f"induction {LEAD_DEPTH}") +
                                   smtbmc(lead_smt2, folder / "lead_step.log", LEAD_DEPTH, True)))
        # both covers of the wrapper, a transmission of each role, so that the assumptions leave them
        reach_smt2 = model(folder, reach, "reach", [], [])
        futures.append(pool.submit(lambda: ("transmissions reached", f"cover {COVER_DEPTH}") +
                                   smtbmc(reach_smt2, folder / "reach.log", COVER_DEPTH, False, True)))
        futures += [pool.submit(check_one, folder, base, names, i) for i in range(len(names))
                    if only is None or only.search(names[i])]
        for future in futures:
            checks.append(future.result())

    failed = [c for c in checks if not c[2]]
    lines = [f"{name:40s} {kind:13s} {'pass' if ok else 'FAIL'} {seconds:6.1f} s  {last}"
             for name, kind, ok, seconds, last in checks]
    lines.append(f"{len(checks) - len(failed)} passed, {len(failed)} failed, "
                 f"{time.monotonic() - start:.0f} s with {jobs} jobs, solver {SOLVER}"
                 + (f", {' '.join(SLOT_DEFINES)}" if SLOT_DEFINES else ""))
    (folder / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
