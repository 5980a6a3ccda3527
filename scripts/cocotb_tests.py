#!/usr/bin/env python3
"""List the cocotb tests of a testbench folder and sum their results.

  cocotb_tests.py list PATH MODULE...        print module.function of every test,
                                             PATH being folders joined by ':'
  cocotb_tests.py count RUN_FOLDER NAME...   sum one testbench, write RUN_FOLDER/counts
  cocotb_tests.py total RUN_FOLDER...        print 'N passed, N failed' over testbenches
  cocotb_tests.py times RUN_FOLDER...        print the slowest runs, the time of each folder,
                                             the sums and the span from first start to last end
  cocotb_tests.py save TABLE RUN_FOLDER...   write the time of every run into TABLE
  cocotb_tests.py order TABLE RUN_FOLDER...  print the jobs planned in the run folders,
                                             longest first by TABLE

Every test case of a run is counted on its own, a pytest run holding several. A failure of a
test case listed in dv/tests/known_failures.txt (folder/module.test and its reason) is printed
as a known failure and not counted as failed. A run that leaves no readable results, or exits
with an error that no case shows, fails as folder/run. A line whose name starts with
'verilator:' holds only for the runs on Verilator, which set NPL_SIMULATOR.
"""

import ast
import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def is_test_decorator(node):
    target = node.func if isinstance(node, ast.Call) else node
    if isinstance(target, ast.Attribute):
        return target.attr == "test" and isinstance(target.value, ast.Name) and target.value.id == "cocotb"
    return isinstance(target, ast.Name) and target.id == "test"


def is_skipped(node):
    if not isinstance(node, ast.Call):
        return False
    for keyword in node.keywords:
        if keyword.arg == "skip" and isinstance(keyword.value, ast.Constant) and keyword.value.value is True:
            return True
    return False


def find_module(search_path, module):
    for folder in search_path.split(":"):
        path = Path(folder, *module.split(".")).with_suffix(".py")
        if path.exists():
            return path
    raise SystemExit(f"test module {module} not found in {search_path}")


def list_tests(search_path, modules):
    names = []
    for module in modules:
        path = find_module(search_path, module)
        tree = ast.parse(path.read_text(), filename=str(path))
        for node in tree.body:
            if not isinstance(node, (ast.AsyncFunctionDef, ast.FunctionDef)):
                continue
            decorators = [d for d in node.decorator_list if is_test_decorator(d)]
            if decorators and not any(is_skipped(d) for d in decorators):
                names.append(f"{module}.{node.name}")
    return names


KNOWN_FILE = Path(__file__).resolve().parent.parent / "dv" / "tests" / "known_failures.txt"


def known_failures():
    known = {}
    if KNOWN_FILE.exists():
        for line in KNOWN_FILE.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                test_id, _, reason = line.partition(" ")
                known[test_id] = reason.strip()
    return known


def case_id(folder_name, case):
    """folder/module.test of one test case; pytest's package path up to the folder is dropped."""
    module = case.get("classname") or ""
    marker = f"tests.{folder_name}."
    if marker in module:
        module = module[module.rindex(marker) + len(marker):]
    return f"{folder_name}/{module}.{case.get('name')}" if module else f"{folder_name}/{case.get('name')}"


def run_cases(run_folder, name):
    """(test id, failure note or None) of every test case of one run. A run without readable results,
    or whose exit code tells of a failure that no case shows, gives a failure under folder/run."""
    folder = Path(run_folder, name)
    run_id = f"{Path(run_folder).name}/{name}"
    results = folder / "results.xml"
    rc_file = folder / "rc"
    rc = int(rc_file.read_text().strip() or 1) if rc_file.exists() else 1
    if not results.exists():
        return [(run_id, f"{name}: no results (exit {rc}), see {folder}/sim.log")]
    try:
        root = ElementTree.parse(results).getroot()
    except ElementTree.ParseError as error:
        return [(run_id, f"{name}: results not readable ({error}), see {folder}/sim.log")]

    cases = []
    for case in root.iter("testcase"):
        if case.find("skipped") is not None:
            continue
        failed = case.find("failure") is not None or case.find("error") is not None
        cases.append((case_id(Path(run_folder).name, case),
                      f"{name}: {case.get('name')} failed, see {folder}/sim.log" if failed else None))

    # an assertion that fires after the last test only shows in the exit code
    if rc != 0 and all(note is None for _, note in cases):
        cases.append((run_id, f"{name}: exit {rc}, see {folder}/sim.log"))
    if not cases:
        cases.append((run_id, f"{name}: no test ran"))
    return cases


def judge_run(run_folder, name, known):
    """(passed, failed, known failures, lines) of one run, a failing case listed in known being a known failure."""
    passed = failed = known_failed = 0
    lines = []
    for test_id, note in run_cases(run_folder, name):
        if note is None:
            passed += 1
            if test_id in known:
                lines.append(f"{test_id}: listed as a known failure but passed")
        elif test_id in known:
            known_failed += 1
            lines.append(f"{test_id}: known failure, {known[test_id]}")
        else:
            failed += 1
            lines.append(note)
    return passed, failed, known_failed, lines


def count(run_folder, names):
    passed = failed = known_failed = 0
    known = known_failures()
    simulator = os.environ.get("NPL_SIMULATOR", "")
    if simulator:
        known.update({test_id[len(simulator) + 1:]: reason for test_id, reason in known.items()
                      if test_id.startswith(simulator + ":")})
    if not names:
        failed = 1
        print(f"{run_folder}: no tests found")
    for name in names:
        run_passed, run_failed, run_known, lines = judge_run(run_folder, name, known)
        passed += run_passed
        failed += run_failed
        known_failed += run_known
        for line in lines:
            print(line)
    Path(run_folder, "counts").write_text(f"{passed} {failed} {known_failed}\n")
    print(f"{run_folder}: {passed} passed, {failed} failed, {known_failed} known failures")
    return 0 if failed == 0 and passed + known_failed > 0 else 1


def total(run_folders):
    passed = failed = known_failed = 0
    for folder in run_folders:
        counts = Path(folder, "counts")
        if counts.exists():
            bench_passed, bench_failed, bench_known = (int(word) for word in counts.read_text().split())
        else:
            print(f"{folder}: did not run")
            bench_passed, bench_failed, bench_known = 0, 1, 0
        passed += bench_passed
        failed += bench_failed
        known_failed += bench_known
    if known_failed:
        print(f"{known_failed} known failures, listed in dv/tests/known_failures.txt")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


def seconds(text):
    minutes, _, rest = text.rstrip("s").partition("m")
    return 60 * float(minutes) + float(rest)


def read_runs(run_folders):
    """(name, wall, cpu, start, end) of every timed run; cpu is None where the run kept none."""
    runs = []
    for folder in run_folders:
        for wall in sorted(Path(folder).glob("*/wall")):
            start, end = (float(word) for word in wall.read_text().split())
            cpu = None
            cpu_file = wall.parent / "cpu"
            if cpu_file.exists():
                # the second line of the shell's times holds user and system time of its children
                lines = cpu_file.read_text().split("\n")
                cpu = sum(seconds(word) for word in lines[1].split())
            runs.append((f"{Path(folder).name}/{wall.parent.name}", end - start, cpu, start, end))
    return runs


def longest_first(durations, cores):
    finish = [0.0] * cores
    for duration in sorted(durations, reverse=True):
        slot = finish.index(min(finish))
        finish[slot] += duration
    return max(finish)


def times(run_folders, shown=15):
    runs = read_runs(run_folders)
    if not runs:
        print("no timed runs")
        return 1
    print(f"{'wall (s)':>9} {'cpu (s)':>8}  run")
    for name, wall, cpu, _, _ in sorted(runs, key=lambda run: -run[1])[:shown]:
        print(f"{wall:9.0f} {'' if cpu is None else f'{cpu:8.0f}':>8}  {name}")

    folders = {}
    for name, wall, cpu, _, _ in runs:
        entry = folders.setdefault(name.split("/")[0], [0, 0.0, 0.0, 0.0])
        entry[0] += 1
        entry[1] += wall
        entry[2] += wall if cpu is None else cpu
        entry[3] = max(entry[3], wall)
    print()
    print(f"{'folder':18} {'runs':>5} {'wall (s)':>9} {'cpu (s)':>8} {'longest (s)':>12}")
    for folder, (count, wall, cpu, longest) in sorted(folders.items(), key=lambda item: -item[1][1]):
        print(f"{folder:18} {count:5d} {wall:9.0f} {cpu:8.0f} {longest:12.0f}")

    wall_sum = sum(run[1] for run in runs)
    cpu_runs = [run[2] for run in runs if run[2] is not None]
    span = max(run[4] for run in runs) - min(run[3] for run in runs)
    print()
    print(f"{len(runs)} runs, {wall_sum:.0f} s in all, {span:.0f} s from first start to last end")
    if cpu_runs:
        print(f"{len(cpu_runs)} runs kept their cpu time, {sum(cpu_runs):.0f} s in all")
    # one core a run, started longest first
    walls = [run[1] for run in runs]
    print(f"longest first from the run times: {longest_first(walls, 8):.0f} s on 8 cores, "
          f"{longest_first(walls, 2):.0f} s on 2 cores")
    return 0


def read_table(path):
    table = {}
    if Path(path).exists():
        for line in Path(path).read_text().splitlines():
            words = line.split()
            if len(words) == 2 and not line.startswith("#"):
                table[words[0]] = float(words[1])
    return table


def save(path, run_folders):
    table = read_table(path)
    for name, wall, _, _, _ in read_runs(run_folders):
        table[name] = wall
    Path(path).write_text("".join(f"{name} {value:.0f}\n" for name, value in sorted(table.items())))
    print(f"{path}: {len(table)} runs")
    return 0


def order(path, run_folders):
    """Jobs of the run folders' job files, those missing from the table first, then the longest."""
    table = read_table(path)
    jobs = []
    for folder in run_folders:
        job_file = Path(folder, "jobs")
        if job_file.exists():
            for line in job_file.read_text().splitlines():
                target, name = line.split()
                jobs.append((table.get(name, float("inf")), target))
    print(" ".join(target for _, target in sorted(jobs, key=lambda job: -job[0])))
    return 0


def main(argv):
    if len(argv) < 3:
        print(__doc__, file=sys.stderr)
        return 2
    command, first, rest = argv[1], argv[2], argv[3:]
    if command == "list":
        print(" ".join(list_tests(first, rest)))
        return 0
    if command == "count":
        return count(first, rest)
    if command == "total":
        return total([first] + rest)
    if command == "times":
        return times([first] + rest)
    if command == "save":
        return save(first, rest)
    if command == "order":
        return order(first, rest)
    print(__doc__, file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
