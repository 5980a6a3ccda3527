#!/usr/bin/env python3
"""Draw one-line RTL mutants into the table, or run the table.

  mutants.py draw [--seed TEXT] [--control N] [--datapath N] [--files F,...] [--match RE] [--since COMMIT]
                  [--ref COMMIT] [--table FILE]
  mutants.py run [-j N] [--only ID,...] [--skip-units UNIT,...] [--timeout S] [--baseline DIR] [--table FILE]
"""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

from cocotb_tests import judge_run, known_failures

ROOT = Path(__file__).resolve().parent.parent
UNITS = "fe trk acq cir sfd fp sts pay tx rrc key hif".split()
TABLE = ROOT / "dv/mutants/mutants.tsv"
PROOFS = ROOT / "dv/mutants/eqy"
MITERS = ROOT / "dv/mutants/miter"
KILLS = ROOT / "dv/mutants/kills.txt"
WORK = ROOT / "build/mutants"
COPIED = ["rtl", "dv", "doc", "scripts", "tools", "lint", "sw", "Makefile"]
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]
WAIVER_LIMIT = 2
PROOF_KINDS = ("eqy", "miter")

OPERATORS = ["eq_ne", "lt_le", "gt_ge", "invert", "and_or", "add_sub",
             "off_by_one", "stuck", "ternary_swap", "drop_reset"]

CONTROL_WORDS = set("""state section mode vld valid rdy ready en ena enable busy done start stop
    active armed arm req ack gnt grant pending lock locked go first last end wrap full empty push
    pop wr rd we cnt count counter ctr timer ptr sel run clear clr load hit match matched err error
    fault timeout abort flush strobe tick irq overrun underrun missing stall hold freeze capture
    open seen found flag evt trigger fire due commit det""".split())

DATA_WORDS = set("bit bits sign pol polarity chip data din dout sample i q coef crc key".split())

TOKEN = re.compile(r"""(?P<num>\d*\s*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d[\d_]*)
    |(?P<id>[A-Za-z_`$][\w$]*)
    |(?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|\*\*|~&|~\||~\^|\^~|[-+*/%<>!~&|^?:=(){}\[\],;@#.])
    |(?P<space>\s+)|(?P<other>.)""", re.X)
SKIP_START = re.compile(r"(module|endmodule|input|output|inout|reg|integer|genvar|localparam|parameter|"
                        r"function|endfunction|task|endtask|for|generate|endgenerate|initial|case[zx]?|"
                        r"endcase|`|\.|\)|\$(display|error|fatal|finish|warning|info))\b")
NET_DECL = re.compile(r"wire\s+(signed\s+)?(\[[^\]]*\]\s*)?(?P<name>\w+)\s*=")
ONE_BIT = re.compile(r"(?m)^\s*(?:input|output)?\s*(?:wire|reg)\s+(?:signed\s+)?(\w+(?:\s*,\s*\w+)*)\s*[;,=]")


def tokenize(text):
    return [(m.lastgroup, m.group(), m.start(), m.end()) for m in TOKEN.finditer(text) if m.lastgroup != "space"]


def close_of(tokens, open_index):
    depth = 0
    for index in range(open_index, len(tokens)):
        depth += tokens[index][1] in "([{" and tokens[index][0] == "op"
        depth -= tokens[index][1] in ")]}" and tokens[index][0] == "op"
        if depth == 0:
            return index
    return None


def label_end(tokens, position):
    depth = 0
    for index in range(position, len(tokens)):
        kind, text = tokens[index][:2]
        if kind != "op":
            continue
        depth += text in ("(", "[", "{")
        depth -= text in (")", "]", "}")
        if depth == 0 and text == ":":
            return index
        if depth == 0 and text in ("=", "<=", "?", ";"):
            return None
    return None


def parse_line(code):
    """Split one complete statement line into its condition and right-hand side token ranges."""
    tokens = tokenize(code)
    words = [t[1] for t in tokens]
    position = 0
    while position < len(words) and words[position] in ("end", "else"):
        position += 1
    parts = {"tokens": tokens, "cond": None, "rhs": None, "lhs": None, "if": False}
    if position < len(words) and words[position] == "always":
        position = close_of(tokens, position + 2) + 1 if words[position + 1:position + 3] == ["@", "("] else len(words)
    if words[position:position + 2] == ["if", "("]:
        close = close_of(tokens, position + 1)
        if close is None:
            return None
        parts["cond"], parts["if"] = (position + 2, close), True
        position = close + 1
    elif label_end(tokens, position) is not None:
        position = label_end(tokens, position) + 1
        if words[position:position + 2] == ["if", "("]:
            close = close_of(tokens, position + 1)
            if close is None:
                return None
            parts["cond"], parts["if"] = (position + 2, close), True
            position = close + 1
    rest = words[position:]
    if rest in ([], ["begin"]):
        return parts if parts["cond"] else None
    if rest[0] == "assign":
        position += 1
    elif NET_DECL.match(code[tokens[position][2]:]):
        position = words.index("=", position) - 1
    for index in range(position, len(words)):
        if words[index] in ("=", "<=") and words[-1] == ";":
            parts["lhs"], parts["rhs"] = (position, index), (index + 1, len(words) - 1)
            return parts
        if words[index] in ("(", "?", ";"):
            break
    return None


def lhs_name(parts):
    first, last = parts["lhs"]
    return parts["tokens"][first][1] if parts["tokens"][first][0] == "id" else ""


def is_control(parts, one_bit):
    if parts["if"]:
        return True
    name = lhs_name(parts)
    if not name:
        return False
    words = {word.rstrip("0123456789") for word in re.sub(r"_(q|d|n|r|s\d|e\d|reg|next)$", "", name).split("_")}
    target = [t[1] for t in parts["tokens"][parts["lhs"][0]:parts["lhs"][1]]]
    if one_bit(target) and not words & DATA_WORDS:
        return True
    rhs_words = [t[1] for t in parts["tokens"][parts["rhs"][0]:parts["rhs"][1]]]
    counter = name in rhs_words and ("+" in rhs_words or "-" in rhs_words)
    return bool(words & CONTROL_WORDS) or "state" in name or counter


def sites(parts, first, last):
    """Token indices of a region that are outside brackets and replication counts."""
    tokens = parts["tokens"]
    depth = 0
    for index in range(first, last):
        kind, text = tokens[index][:2]
        if kind == "op" and text == "[":
            depth += 1
        elif kind == "op" and text == "]":
            depth -= 1
        elif depth == 0:
            counted = index + 1 < len(tokens) and tokens[index + 1][1] == "{" and tokens[index - 1][1] == "{"
            if not counted:
                yield index


def binary(tokens, index):
    before = tokens[index - 1] if index > 0 else ("op", "(", 0, 0)
    return before[0] in ("id", "num") or before[1] in (")", "]", "}")


def bump(text):
    match = re.fullmatch(r"(\d*)\s*'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if not match:
        if "'" in text:
            return None
        return str(int(text.replace("_", "")) - 1 if int(text.replace("_", "")) > 0 else 1)
    width, signed, base, digits = match.groups()
    radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
    value = int(digits.replace("_", ""), radix)
    limit = (1 << int(width)) - 1 if width else None
    value = value - 1 if value > 0 else 1
    if limit is not None and value > limit:
        return None
    digits_new = format(value, {2: "b", 8: "o", 10: "d", 16: "x"}[radix])
    if radix != 10:
        digits_new = digits_new.zfill(len(digits.replace("_", "")))
    return f"{width}'{signed}{base}{digits_new}"


def ternary_spans(parts, first, last):
    tokens = parts["tokens"]
    for question in range(first, last):
        if tokens[question][1] != "?":
            continue
        depth, nested, colon = 0, 0, None
        for index in range(question + 1, last):
            text = tokens[index][1]
            depth += text in "([{"
            depth -= text in ")]}"
            if depth < 0:
                end = index
                break
            if depth == 0 and text == "?":
                nested += 1
            elif depth == 0 and text == ":":
                if nested == 0 and colon is None:
                    colon = index
                nested -= nested > 0
            if depth == 0 and text == "," and colon is not None:
                end = index
                break
        else:
            end = last
        if colon is not None:
            return (question + 1, colon - 1), (colon + 1, end - 1)
    return None


def mutations(parts, code, in_reset, one_bit):
    """Every (operator, new code) the fixed operator list allows on the line."""
    tokens = parts["tokens"]
    found = {name: [] for name in OPERATORS}
    regions = [r for r in (parts["cond"], parts["rhs"]) if r]

    def swap(index, text):
        return code[:tokens[index][2]] + text + code[tokens[index][3]:]

    pairs = {"eq_ne": {"==": "!=", "!=": "=="}, "lt_le": {"<": "<=", "<=": "<"},
             "gt_ge": {">": ">=", ">=": ">"}, "and_or": {"&&": "||", "||": "&&", "&": "|", "|": "&"},
             "add_sub": {"+": "-", "-": "+"}}
    for first, last in regions:
        for index in sites(parts, first, last):
            kind, text = tokens[index][:2]
            for name, table in pairs.items():
                if kind == "op" and text in table and (name in ("eq_ne", "lt_le", "gt_ge") or binary(tokens, index)):
                    found[name].append(swap(index, table[text]))
            if kind == "num":
                new = bump(text.replace(" ", ""))
                if new:
                    found["off_by_one"].append(swap(index, new))
    if parts["cond"]:
        first, last = parts["cond"]
        start, end = tokens[first][2], tokens[last - 1][3]
        found["invert"].append(code[:start] + "!(" + code[start:end] + ")" + code[end:])
    if parts["rhs"]:
        first, last = parts["rhs"]
        start, end = tokens[first][2], tokens[last - 1][3]
        lhs_first, lhs_last = parts["lhs"]
        target = [t[1] for t in tokens[lhs_first:lhs_last]]
        if one_bit(target):
            value = code[start:end].strip()
            found["stuck"].append(code[:start] + ("1'b1" if value in ("1'b0", "0") else "1'b0") + code[end:])
            if value not in ("1'b0", "0", "1'b1", "1"):
                found["stuck"].append(code[:start] + "1'b1" + code[end:])
        spans = ternary_spans(parts, first, last)
        if spans:
            (a0, a1), (b0, b1) = spans
            a = code[tokens[a0][2]:tokens[a1][3]]
            b = code[tokens[b0][2]:tokens[b1][3]]
            found["ternary_swap"].append(code[:tokens[a0][2]] + b + code[tokens[a1][3]:tokens[b0][2]] + a
                                         + code[tokens[b1][3]:])
        if in_reset and tokens[parts["lhs"][1]][1] == "<=":
            prefix = code[:tokens[lhs_first][2]].strip()
            found["drop_reset"].append(prefix + ";" if prefix else "")
    return {name: [n for n in news if n.strip() != code.strip()] for name, news in found.items() if news}


def scan(path, text=None):
    """Candidate lines of one RTL file: (line number, code, class, mutations)."""
    lines = (path.read_text() if text is None else text).splitlines()
    if lines and "generated" in lines[0] and "do not edit" in lines[0]:
        return []
    text = "\n".join(lines)
    single = set()
    for match in ONE_BIT.finditer(text):
        for name in re.split(r"\s*,\s*", match.group(1)):
            single.add(name)
    vectors = set(re.findall(r"(?:wire|reg)\s+(?:signed\s+)?\[[^\]]*\]\s*(\w+)\s*[;,=)]", text))

    def one_bit(target):
        if target == [target[0]] and target[0] in single:
            return True
        if len(target) >= 4 and target[0] in vectors and target[1] == "[" and target[-1] == "]":
            return ":" not in target and "+:" not in target and "-:" not in target
        return False

    found, stack, ifdef, in_comment = [], [], 0, False
    for number, raw in enumerate(lines, 1):
        code = raw
        if in_comment:
            if "*/" not in code:
                continue
            code, in_comment = code.split("*/", 1)[1], False
        code = re.sub(r"/\*.*?\*/", "", code.split("//")[0])
        if "/*" in code:
            code, in_comment = code.split("/*")[0], True
        stripped = code.strip()
        if re.match(r"`(ifdef|ifndef)", stripped):
            ifdef += 1
        elif stripped.startswith("`endif"):
            ifdef -= 1
        words = re.findall(r"\w+", stripped)
        leading_end = 1 if words[:1] == ["end"] else 0
        for _ in range(leading_end):
            stack and stack.pop()
        if stripped.startswith("function") or stripped.startswith("task"):
            stack.append("function")
        if stripped.startswith("endfunction") or stripped.startswith("endtask"):
            stack and stack.pop()
        procedural = "always" in stack or "function" in stack or stripped.startswith("always")
        in_reset = "reset" in stack
        reset_if = re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", stripped)
        candidate = None
        if stripped and not ifdef and not SKIP_START.match(stripped) and not reset_if:
            parts = parse_line(stripped)
            if parts and parts["lhs"] and lhs_name(parts).startswith("unused"):
                parts = None
            elif parts and parts["if"] and not procedural:
                parts = None
            elif parts and parts["lhs"] and not procedural and not re.match(r"(assign|wire)\b", stripped):
                parts = None
            if parts:
                options = mutations(parts, stripped, in_reset, one_bit)
                if options:
                    candidate = (number, stripped, "control" if is_control(parts, one_bit) else "datapath", options)
        if candidate:
            found.append(candidate)
        if reset_if and not stripped.endswith("begin"):
            in_reset_line = re.sub(r"^.*?\bif\s*\(\s*!\s*rst_n\s*\)\s*", "", stripped)
            parts = parse_line(in_reset_line)
            if parts and parts["lhs"]:
                prefix = stripped[:len(stripped) - len(in_reset_line)]
                options = mutations(parts, in_reset_line, True, one_bit)
                options = {name: [prefix + (new or ";") for new in news] for name, news in options.items()}
                if options:
                    found.append((number, stripped, "control" if is_control(parts, one_bit) else "datapath", options))
        opened = words.count("begin") + words.count("fork")
        closed = words.count("end") - leading_end + words.count("join")
        for _ in range(closed):
            stack and stack.pop()
        for index in range(opened):
            if index == opened - 1 and stripped.startswith("always"):
                stack.append("always")
            elif index == opened - 1 and reset_if:
                stack.append("reset")
            else:
                stack.append("block")
    return found


def pick(key, options):
    digest = int(hashlib.sha256(key.encode()).hexdigest(), 16)
    names = sorted(options, key=OPERATORS.index)
    name = names[digest % len(names)]
    return name, options[name][(digest // len(names)) % len(options[name])]


def squeeze(text):
    return re.sub(r"\s+", "", text)


def read_table(path):
    if not path.exists():
        return []
    rows = [line.split("\t") for line in path.read_text().splitlines() if line.strip()]
    return [dict(zip(COLUMNS, row + [""] * (len(COLUMNS) - len(row)))) for row in rows[1:]]


def seed_file(seed):
    WORK.mkdir(parents=True, exist_ok=True)
    path = WORK / f"seed-{hashlib.sha256(seed.encode()).hexdigest()[:12]}.bin"
    stream = b"".join(hashlib.sha256(f"{seed}:{n}".encode()).digest() for n in range(1 << 15))
    path.write_bytes(stream)
    return path


def shuffled(entries, count, random_source):
    listing = "".join(f"{file}:{number}\n" for file, number, _, _ in entries)
    chosen = subprocess.run(["shuf", "-n", str(count), f"--random-source={random_source}"], input=listing,
                            capture_output=True, text=True, check=True).stdout.split()
    index = {f"{entry[0]}:{entry[1]}": entry for entry in entries}
    return [index[key] for key in chosen]


def added_lines(relative, since, ref):
    """Numbers of the lines of the file at ref that are not in it at commit since."""
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", since, ref or "HEAD", "--", relative],
                          capture_output=True, text=True, check=True).stdout
    added = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        added.update(range(first, first + count))
    return added


def draw(args):
    table = Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], squeeze(row["old"])) for row in rows}
    if args.files:
        paths = [ROOT / name for name in args.files.split(",")]
    else:
        paths = [path for unit in UNITS for path in sorted((ROOT / "rtl" / unit).glob("*.v"))]
    wanted = re.compile(args.match) if args.match else None
    pools = {}
    for path in paths:
        relative = str(path.relative_to(ROOT))
        # with --files every file draws its own quota, otherwise the units share one pool
        group = relative if args.files else "all"
        text = None
        if args.ref:
            text = subprocess.run(["git", "-C", str(ROOT), "show", f"{args.ref}:{relative}"],
                                  capture_output=True, text=True, check=True).stdout
        fresh = added_lines(relative, args.since, args.ref) if args.since else None
        for number, code, kind, options in scan(path, text):
            if (relative, squeeze(code)) in taken or (wanted and not wanted.search(code)):
                continue
            if fresh is not None and number not in fresh:
                continue
            pools.setdefault(group, {"control": [], "datapath": []})[kind].append((relative, number, code, options))
    random_source = seed_file(args.seed)
    drawn = []
    for group, pool in pools.items():
        for kind, count in (("control", args.control), ("datapath", args.datapath)):
            picked = shuffled(pool[kind], count, random_source)
            if len(picked) < count:
                print(f"{group}: only {len(picked)} {kind} candidates")
            drawn += [(kind, entry) for entry in picked]
        print(f"{group}: {len(pool['control'])} control, {len(pool['datapath'])} datapath candidates")
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for offset, (kind, (file, number, code, options)) in enumerate(drawn):
        operator, new = pick(f"{file}:{code}", options)
        unit = file.split("/")[1]
        rows.append({"id": f"m{next_id + offset:02d}", "unit": unit, "file": file, "line": str(number),
                     "class": kind, "old": code, "new": new, "test": unit, "waiver": ""})
        print(f"m{next_id + offset:02d} {kind:8} {operator:12} {file}:{number}")
    table.parent.mkdir(parents=True, exist_ok=True)
    table.write_text("\t".join(COLUMNS) + "\n" + "".join("\t".join(row[c] for c in COLUMNS) + "\n" for row in rows))
    return 0


def make_copy(folder, origin=ROOT):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", ".pytest_cache", "sim_build")
    for name in COPIED:
        source = origin / name
        if source.is_dir():
            shutil.copytree(source, folder / name, ignore=ignore)
        elif source.exists():
            shutil.copy2(source, folder / name)


def apply(folder, row):
    path = folder / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    matches = [n for n, line in enumerate(lines) if squeeze(line) == squeeze(row["old"])]
    if not matches:
        return False
    number = min(matches, key=lambda n: abs(n + 1 - int(row["line"])))
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = (indent + row["new"] + "\n") if row["new"] else "\n"
    path.write_text("".join(lines))
    return True


def make_target(folder, target, log_name, timeout):
    """Run one make target of a copy; return its time and whether it timed out and was killed."""
    started = time.monotonic()
    with open(folder / log_name, "w") as log:
        process = subprocess.Popen(["make", "--no-print-directory", target], cwd=folder, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return time.monotonic() - started, True
    return time.monotonic() - started, False


def run_test(folder, test, timeout):
    """Return 'passed', 'failed', 'no build' or 'timeout' for one test folder of a copy."""
    elapsed, timed_out = make_target(folder, f"test-{test}", f"test-{test}.log", timeout)
    if timed_out:
        return "timeout", elapsed
    return folder_state(folder / "build/test" / test), elapsed


def folder_state(run_folder):
    """'passed', 'failed' or 'no build' of a test folder's run, from its counts."""
    # counts holds passed, failed and known failures; a listed known failure is no kill
    counts = run_folder / "counts"
    passed, failed, known = ([int(w) for w in counts.read_text().split()] + [0])[:3] if counts.exists() else (0, 1, 0)
    if failed == 0 and passed + known > 0:
        return "passed"
    return "failed" if list(run_folder.glob("*/results.xml")) else "no build"


def plan(folder, test):
    """Names of the simulations of one cocotb test folder, or None for a folder of another kind."""
    subprocess.run(["make", "--no-print-directory", f"plan-{test}"], cwd=folder, stdout=subprocess.DEVNULL,
                   stderr=subprocess.DEVNULL)
    names = folder / "build/test" / test / "names"
    return names.read_text().split() if names.exists() else None


def run_one(folder, test, name, timeout):
    """Return 'passed', 'failed', 'no build' or 'timeout' for one simulation of a cocotb test folder."""
    elapsed, timed_out = make_target(folder, f"job.{test}.{name}", f"test-{test}.{name}.log", timeout)
    if timed_out:
        return "timeout", elapsed
    return run_state(folder / "build/test" / test, test, name), elapsed


def run_state(run_folder, test, name):
    """'passed', 'failed' or 'no build' of one simulation; a listed known failure is no kill."""
    passed, failed, known, _ = judge_run(run_folder, name, known_failures())
    if failed == 0 and passed + known > 0:
        return "passed"
    return "failed" if (run_folder / name / "results.xml").exists() else "no build"


def prove(folder, base, row, timeout):
    """Return 'equivalent' when eqy proves the mutated copy equal to the unchanged one."""
    work = folder / "eqy"
    work.mkdir()
    shutil.copytree(base / "rtl", work / "gold")
    shutil.copytree(folder / "rtl", work / "gate")
    config = (PROOFS / f"{row['id']}.eqy").read_text()
    (work / f"{row['id']}.eqy").write_text(config)
    log = open(folder / "eqy.log", "w")
    process = subprocess.Popen(["eqy", "-f", "-j", "2", f"{row['id']}.eqy"], cwd=work, stdout=log,
                               stderr=subprocess.STDOUT, start_new_session=True, env=dict(os.environ, TMPDIR="/tmp"))
    try:
        process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return "timeout"
    return "equivalent" if process.returncode == 0 else "not proved"


def miter_source(top, ports, valid=None):
    """A wrapper that drives both copies from the same inputs, starts them in reset and
    asserts that every output agrees in every cycle, or only while its valid output is
    high where `valid` names one."""
    valid = valid or {}
    inputs = [name for name, port in ports.items() if port["direction"] == "input"]
    outputs = [name for name, port in ports.items() if port["direction"] == "output"]

    def width(name):
        bits = len(ports[name]["bits"])
        return f"[{bits - 1}:0] " if bits > 1 else ""

    lines = ["module npl_miter ("]
    lines += [f"    input wire {width(name)}{name}," for name in inputs[:-1]]
    lines += [f"    input wire {width(inputs[-1])}{inputs[-1]}", ");", ""]
    for side in ("gold", "gate"):
        lines += [f"  wire {width(name)}{side}_{name};" for name in outputs]
    for side in ("gold", "gate"):
        connections = [f"      .{name}({name})" for name in inputs] + [f"      .{name}({side}_{name})" for name in outputs]
        lines += ["", f"  npl_{side} u_{side} (", ",\n".join(connections), "  );"]
    lines += ["", "  reg started = 1'b0;", "", "  always @(posedge clk) started <= 1'b1;", "",
              "  always @* begin", "    if (!started) assume (!rst_n);"]
    lines += [f"    if (gold_{valid[name]}) assert (gold_{name} == gate_{name});" if name in valid
              else f"    assert (gold_{name} == gate_{name});" for name in outputs]
    lines += ["  end", "", "endmodule", ""]
    return "\n".join(lines)


def prove_miter(folder, base, row, timeout):
    """Return 'equivalent' when every proof file of the row, miter/<id>.txt and any
    miter/<id>.<part>.txt, passes within the time left of the row's limit."""
    work = folder / "miter"
    work.mkdir()
    shutil.copytree(base / "rtl", work / "gold")
    shutil.copytree(folder / "rtl", work / "gate")
    started = time.monotonic()
    specs = [MITERS / f"{row['id']}.txt"] + sorted(MITERS.glob(f"{row['id']}.*.txt"))
    for path in specs:
        part = work / path.stem
        part.mkdir()
        state = prove_part(work, part, path, folder / f"miter.{path.stem}.log",
                           timeout - (time.monotonic() - started))
        if state != "equivalent":
            return state
    return "equivalent"


def prove_part(work, part, path, log_path, timeout):
    """One proof file: a miter of the unchanged and mutated module, or with ``ignored`` a
    proof on the unchanged module alone that an input is not read while its strobe is low."""
    if timeout <= 0:
        return "timeout"
    spec = dict(line.split(None, 1) for line in path.read_text().splitlines()
                if line.strip() and not line.startswith("#"))
    top, files = spec["top"].strip(), spec["files"].split()
    params = " ".join(f"-set {word.replace('=', ' ')}" for word in spec.get("params", "").split())

    def read(side):
        paths = " ".join(str(work / side / name) for name in files)
        script = [f"read_verilog -sv -I {work / side / 'include'} {paths}"]
        if params:
            script.append(f"chparam {params} {top}")
        # a RAM wrapper left as the same black box on both sides, whose outputs agree while its inputs do
        script += [f"blackbox {name}" for name in spec.get("blackbox", "").split()]
        # undriven and x bits, those of part selects out of range among them, read as zero on
        # both sides, so that they cannot differ
        return script + [f"prep -top {top}", "flatten", "techmap t:$shiftx", "opt_expr",
                         "setundef -undriven -zero", "setundef -zero"]

    log = open(log_path, "w")
    words = spec.get("valid", "").split()
    valid = dict(zip(words[::2], words[1::2]))
    if "ignored" in spec or ("unmatched" in spec and valid):
        probe = read("gold") + [f"write_json {part / 'ports.json'}"]
        if subprocess.run(["yosys", "-q", "-p", "; ".join(probe)], stdout=log, stderr=subprocess.STDOUT).returncode:
            return "no build"
        ports = json.loads((part / "ports.json").read_text())["modules"][top]["ports"]
    if "ignored" in spec:
        # the unchanged module on both sides, the input free on one side while its strobe is low
        name, strobe = spec["ignored"].split()
        for side in ("gold", "gate"):
            (part / f"{side}.v").write_text(wrapper_source(top, ports, {}, (name, strobe if side == "gate" else "1'b1")))
        return prove_induction(part, lambda side: read("gold") + [f"read_verilog {part / (side + '.v')}",
                                                                 "prep -top npl_wrap", "flatten"],
                               "npl_wrap", [f"u_dut.{name}"], log, timeout)
    if "unmatched" in spec:
        if not valid:
            return prove_induction(part, read, top, spec["unmatched"].split(), log, timeout)
        # an output compared only while its valid output is high is masked by it on both sides
        (part / "masked.v").write_text(wrapper_source(top, ports, valid, None))
        return prove_induction(part, lambda side: read(side) + [f"read_verilog {part / 'masked.v'}",
                                                               "prep -top npl_wrap", "flatten"],
                               "npl_wrap", [f"{prefix}{name}" for name in spec["unmatched"].split()
                                            for prefix in ("u_dut.", "inner_")], log, timeout)
    probe = read("gold") + [f"write_json {part / 'ports.json'}"]
    if subprocess.run(["yosys", "-q", "-p", "; ".join(probe)], stdout=log, stderr=subprocess.STDOUT).returncode:
        return "no build"
    ports = json.loads((part / "ports.json").read_text())["modules"][top]["ports"]
    (part / "npl_miter.sv").write_text(miter_source(top, ports, valid))
    script = (read("gold") + [f"rename {top} npl_gold", "design -stash gold"] + read("gate")
              + [f"rename {top} npl_gate", "design -copy-from gold -as npl_gold npl_gold",
                 f"read_verilog -sv -formal {part / 'npl_miter.sv'}", "prep -top npl_miter"])
    (part / "miter.sby").write_text("[options]\nmode prove\n\n[engines]\n" + spec.get("engine", "abc pdr").strip()
                                    + "\n\n[script]\n" + "\n".join(script) + "\n")
    process = subprocess.Popen(["sby", "-f", "miter.sby"], cwd=part, stdout=log, stderr=subprocess.STDOUT,
                               start_new_session=True, env=dict(os.environ, TMPDIR="/tmp"))
    try:
        process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return "timeout"
    return "equivalent" if process.returncode == 0 else "not proved"


def wrapper_source(top, ports, valid, ignored):
    """npl_wrap around one copy of top with the same ports. An output named in `valid` reads
    zero while its valid output is low. With `ignored` (input, strobe) the copy gets the
    input only while the strobe is high and the extra input npl_other otherwise."""
    def width(name):
        bits = len(ports[name]["bits"])
        return f"[{bits - 1}:0] " if bits > 1 else ""

    names = list(ports)
    declared = [f"    {ports[name]['direction']} wire {width(name)}{name}" for name in names]
    if ignored:
        declared.append(f"    input wire {width(ignored[0])}npl_other")
    lines = ["module npl_wrap (", ",\n".join(declared), ");", ""]
    lines += [f"  wire {width(name)}inner_{name};" for name in valid]
    connections = []
    for name in names:
        if name in valid:
            connections.append(f"      .{name}(inner_{name})")
        elif ignored and name == ignored[0]:
            connections.append(f"      .{name}({ignored[1]} ? {name} : npl_other)")
        else:
            connections.append(f"      .{name}({name})")
    lines += ["", f"  {top} u_dut (", ",\n".join(connections), "  );", ""]
    lines += [f"  assign {name} = {strobe} ? inner_{name} : {len(ports[name]['bits'])}'d0;"
              for name, strobe in valid.items()]
    return "\n".join(lines + ["", "endmodule", ""])


def prove_induction(work, read, top, unmatched, log, timeout):
    """Equivalence by induction of depth 2 over every signal of the two copies except the
    changed register and its combinational cone, which are left unmatched. The two copies
    agree on every matched register in reset, so the induction holds from reset on."""
    (work / "unmatched.txt").write_text("".join(f"{name}\n" for name in unmatched))
    script = (read("gold") + ["memory_map", "opt_clean", "async2sync", f"rename {top} gold",
                              "design -stash gold"]
              + read("gate") + ["memory_map", "opt_clean", "async2sync", f"rename {top} gate", "design -copy-from gold -as gold gold",
                                f"equiv_make -blacklist {work / 'unmatched.txt'} gold gate equiv",
                                "hierarchy -top equiv", "equiv_simple -seq 2", "equiv_induct -seq 2",
                                f"tee -o {work / 'status.txt'} equiv_status", "equiv_status -assert"])
    try:
        result = subprocess.run(["yosys", "-q", "-p", "; ".join(script)], stdout=log, stderr=subprocess.STDOUT,
                                timeout=timeout, env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        return "timeout"
    return "equivalent" if result.returncode == 0 else "not proved"


def earlier_result(folder, test, name):
    """State and time of a run of the suite on the same tree, or None where it kept none."""
    run_folder = folder / test
    if name is None:
        walls = list(run_folder.glob("*/wall"))
        if not (run_folder / "counts").exists() or not walls:
            return None
        start, end = (float(word) for word in walls[0].read_text().split())
        return folder_state(run_folder), end - start
    wall = run_folder / name / "wall"
    if not wall.exists() or not (run_folder / name / "results.xml").exists():
        return None
    start, end = (float(word) for word in wall.read_text().split())
    return run_state(run_folder, test, name), end - start


def read_kills():
    kills = {}
    if KILLS.exists():
        for line in KILLS.read_text().splitlines():
            words = line.split()
            if len(words) == 2 and not line.startswith("#"):
                kills[words[0]] = words[1]
    return kills


def run(args):
    global WORK
    WORK = Path(args.work).resolve()
    run_started = time.monotonic()
    rows = read_table(Path(args.table))
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]
    skipped = [row["id"] for row in rows if row["unit"] in args.skip_units.split(",")]
    rows = [row for row in rows if row["id"] not in skipped]
    if skipped:
        print(f"rows of {args.skip_units} left out: {' '.join(skipped)}")
    WORK.mkdir(parents=True, exist_ok=True)
    base = WORK / "base"
    make_copy(base)
    tests = sorted({row["test"] for row in rows if row["test"] not in PROOF_KINDS})
    names = {test: plan(base, test) for test in tests}

    # every simulation of the unchanged copy is a job of its own, longest first by the table of
    # the suite, so that the pool stays full
    table = {}
    for line in (ROOT / "dv/tests/test_times.txt").read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            table[words[0]] = float(words[1])
    jobs = [(test, name) for test in tests for name in (names[test] or [None])]
    jobs.sort(key=lambda job: -table.get(f"{job[0]}/{job[1]}", float("inf")))

    def baseline(job):
        test, name = job
        if args.baseline:
            reused = earlier_result(Path(args.baseline), test, name)
            if reused:
                return reused
        if name is None:
            return run_test(base, test, args.timeout)
        return run_one(base, test, name, args.timeout)

    kills = read_kills()
    outcome, timing = {}, {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for job, (state, elapsed) in zip(jobs, pool.map(baseline, jobs)):
            outcome[job], timing[job] = state, elapsed
    ready = {test: all(state == "passed" for job, state in outcome.items() if job[0] == test) for test in tests}

    # every row has a thread, and every simulation or proof takes one of the -j slots
    slots = threading.Semaphore(args.jobs)
    busy = {row["id"]: 0.0 for row in rows}
    lock = threading.Lock()

    def slot(function, *arguments):
        with slots:
            started = time.monotonic()
            result = function(*arguments)
        with lock:
            busy[arguments[0].name] += time.monotonic() - started
        return result

    def one(row):
        state, name = verdict(row)
        return state, name, busy[row["id"]]

    def verdict(row):
        test = row["test"]
        if test not in PROOF_KINDS and not ready[test]:
            return "waiting", ""
        # every row starts from the unchanged copy, so that edits made meanwhile in the tree are not mixed in
        folder = WORK / row["id"]
        slot(make_copy, folder, base)
        if not apply(folder, row):
            return "line gone", ""
        if test == "eqy":
            return slot(prove, folder, base, row, args.timeout), ""
        if test == "miter":
            return slot(prove_miter, folder, base, row, args.timeout), ""
        if names[test] is None:
            limit = min(args.timeout, max(120, 5 * timing[(test, None)]))
            state = slot(run_test, folder, test, limit)[0]
            if state == "passed":
                return ("waived" if row["waiver"] else "survived"), ""
            return {"failed": "killed"}.get(state, state), ""
        # the test that killed the row last time first, then shortest first; the first failure ends the row
        first = kills.get(row["id"])
        order = sorted(names[test], key=lambda name: (name != first, timing[(test, name)]))
        limits = {name: min(args.timeout, max(120, 5 * timing[(test, name)])) for name in order}
        if row["waiver"]:
            # a waived row is expected to pass every test, so they run side by side
            with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as inner:
                states = list(inner.map(lambda name: slot(run_one, folder, test, name, limits[name])[0], order))
            for name, state in zip(order, states):
                if state != "passed":
                    return {"failed": "killed"}.get(state, state), name
            return "waived", ""
        for name in order:
            state = slot(run_one, folder, test, name, limits[name])[0]
            if state != "passed":
                return {"failed": "killed"}.get(state, state), name
        return "survived", ""

    # waived rows run every test of their folder, so they start first
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(rows))) as pool:
        futures = {row["id"]: pool.submit(one, row) for row in sorted(rows, key=lambda row: not row["waiver"])}
        results = [futures[row["id"]].result() for row in rows]
    print(f"{'id':4} {'unit':4} {'class':8} {'test':10} {'status':10} {'time (s)':>8}  by")
    for row, (state, name, elapsed) in zip(rows, results):
        print(f"{row['id']:4} {row['unit']:4} {row['class']:8} {row['test']:10} {state:10} {elapsed:8.0f}  {name}")
    found = dict(kills)
    found.update({row["id"]: name for row, (state, name, _) in zip(rows, results) if state == "killed" and name})
    (WORK / "kills.txt").write_text("".join(f"{key} {found[key]}\n" for key in sorted(found, key=lambda k: int(k[1:]))))
    base_time = sum(timing.values())
    row_time = sum(elapsed for _, _, elapsed in results)
    print(f"unchanged copy {base_time:.0f} s, rows {row_time:.0f} s, summed over the runs; "
          f"{time.monotonic() - run_started:.0f} s in all")
    states = [state for state, _, _ in results]
    waived = sum(1 for row in read_table(Path(args.table)) if row["waiver"])
    good = ("killed", "equivalent", "waived")
    passed = sum(state in good for state in states)
    failed = sum(state not in good for state in states)
    if waived > WAIVER_LIMIT:
        print(f"{waived} waivers, at most {WAIVER_LIMIT} allowed")
        failed += 1
    for test in tests:
        if not ready[test]:
            bad = [f"{name} ({state})" for (folder, name), state in outcome.items() if folder == test and state != "passed"]
            print(f"{test}: unit tests do not pass ({', '.join(bad)}), its rows wait")
    order = ["killed", "equivalent", "waived", "survived", "not proved", "timeout", "no build", "line gone", "waiting"]
    counts = {state: states.count(state) for state in order + sorted(set(states) - set(order))}
    print(", ".join(f"{number} {state}" for state, number in counts.items()))
    print(f"{len(rows)} rows: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--seed", default="nopal-mutants-1")
    draw_parser.add_argument("--control", type=int, default=15)
    draw_parser.add_argument("--datapath", type=int, default=15)
    draw_parser.add_argument("--table", default=str(TABLE))
    draw_parser.add_argument("--files", default="", help="comma-separated RTL files, each drawing its own quota")
    draw_parser.add_argument("--match", default="", help="only lines whose code matches this expression")
    draw_parser.add_argument("--since", default="", help="only lines added after this commit")
    draw_parser.add_argument("--ref", default="", help="draw from the files of this commit or branch")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--only", default="")
    run_parser.add_argument("--skip-units", default="")
    run_parser.add_argument("--timeout", type=float, default=900)
    run_parser.add_argument("--table", default=str(TABLE))
    run_parser.add_argument("--work", default=str(WORK), help="folder of the copies, so that two runs can go on at once")
    run_parser.add_argument("--baseline", default="", help="run folder of the suite on the same tree, whose results stand for the unchanged copy")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
