#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/table.csv and run them on copies."""

import argparse
import concurrent.futures
import csv
import difflib
import functools
import hashlib
import os
import random
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.csv"
WORK = Path(os.environ.get("MUTANT_WORK", ROOT / "build/mutants")).resolve()
DROPPED = ROOT / "dv/mutants/dropped.csv"
REPORT = WORK / "report.csv"
RUNTIME = WORK / "runtime"
RUNTIME_READY = threading.Event()
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "waiver"]
TOTAL = 30
MIN_PER_UNIT = 3
MAX_WAIVED = 2
JOBS = 4

# Mutated files by unit, each unit named after the unit test that exercises them
UNITS = {
    "keyarb": ["rtl/brl_key.sv", "rtl/brl_key_fifo.sv", "rtl/brl_slot_arb.sv"],
    "pipe": ["rtl/brl_lpm_pipe.sv", "rtl/brl_lpm_level.sv", "rtl/brl_ram_lanes.sv"],
    "probe": ["rtl/brl_acl_probe.sv"],
    "acl_upd": ["rtl/brl_acl_upd.sv", "rtl/brl_acl_clean.sv", "rtl/brl_acl_stash.sv",
                "rtl/brl_acl_port.sv"],
    "lpm_upd": ["rtl/brl_lpm_upd.sv", "rtl/brl_lpm_plan.sv", "rtl/brl_lpm_copy.sv",
                "rtl/brl_lpm_host.sv", "rtl/brl_lpm_reserve.sv"],
    "alloc": ["rtl/brl_alloc.sv", "rtl/brl_alloc_bank.sv", "rtl/brl_alloc_run.sv",
              "rtl/brl_alloc_quarantine.sv", "rtl/brl_alloc_reserve.sv"],
    "cmd": ["rtl/brl_cmd.sv", "rtl/brl_cmd_regs.sv", "rtl/brl_fifo.sv"],
}

VERILATOR = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-O2"]
MAKE_JOBS = 2
OPT = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
PLUSARGS = ["+SEED=11", "+verilator+seed+11", "+verilator+rand+reset+2"]
SEED = "11"

TOKEN = re.compile(r"""\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[01xz]|\d+|[A-Za-z_$][\w$]*
    |<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|->|\+:|-:|~&|~\||~\^|\^~|::|\+\+|--|\S""",
                   re.X)
SKIP = re.compile(r"^\s*(module|endmodule|import|input|output|inout|logic|wire|reg|localparam|"
                  r"parameter|typedef|function|endfunction|task|endtask|genvar|for|always\w*|"
                  r"assert|cover|initial)\b|^\s*[`.)]|\$|rst_n")
LHS = re.compile(r"\s*(?:assign\s+)?((?:[\w.:+\- ]|\[[^\]]*\])+?\s*<?=)[^=]")
CONTROL_LHS = re.compile(r"(_q\b|state|valid|ready|grant|count|cnt|ptr|pointer)")
SWAP = {"==": "!=", "!=": "==", "&&": "||", "||": "&&", "&": "|", "|": "&", "+": "-",
        "-": "+", "<": "<=", "<=": "<", ">": ">=", ">=": ">", "1'b0": "1'b1", "1'b1": "1'b0"}


def code_of(text):
    return text.split("//")[0].rstrip()


def sites(code):
    """Every (start, end, replacement) fault the operator list allows on one line."""
    tokens = [(m.start(), m.end(), m.group()) for m in TOKEN.finditer(code)]
    closing = {}
    stack = []
    for i, (_, _, tok) in enumerate(tokens):
        if tok in ("(", "[", "{"):
            stack.append(i)
        elif tok in (")", "]", "}") and stack:
            closing[stack.pop()] = i

    # Sites left of the assignment are skipped, which keeps the target
    target = LHS.match(code)
    first = target.end(1) if target else 0

    found = []
    stack = []
    for i, (start, end, tok) in enumerate(tokens):
        prev = tokens[i - 1][2] if i else ""
        nxt = tokens[i + 1][2] if i + 1 < len(tokens) else ""
        if tok in ("(", "[", "{"):
            stack.append(i)
        elif tok in (")", "]", "}") and stack:
            stack.pop()
        if start < first:
            continue
        if tok in ("+", "-") and stack:
            group_end = closing.get(stack[-1], len(tokens) - 1)
            inner = code[start:tokens[group_end][1]]
            after = tokens[group_end + 1][2] if group_end + 1 < len(tokens) else ""
            # Part-select bounds and cast widths are left alone
            if tokens[stack[-1]][2] == "[" and ":" in inner or after == "'":
                continue
        if tok in SWAP and not (tok == "<=" and not stack and target is None):
            found.append((start, end, SWAP[tok]))
        elif tok in ("~", "!"):
            found.append((start, end, ""))
        elif prev == "[" and nxt == "]" and re.fullmatch(r"\d+|[A-Za-z_]\w*", tok):
            if tok.isdigit():
                index = str(int(tok) - 1 if int(tok) > 0 else 1)
            else:
                index = f"{tok} + 1"
            found.append((start, end, index))
    return found


def candidates(path):
    """Yield (line number, kind, code) for every mutable statement line of one file."""
    in_always = False
    depth = 0
    lhs = ""
    lines = (ROOT / path).read_text().splitlines()
    for number, text in enumerate(lines, 1):
        code = code_of(text)
        if re.search(r"\balways(_ff|_comb)?\b", code):
            in_always, depth = True, 0
        depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        target = LHS.match(code)
        if target:
            lhs = target.group(1)
        condition = re.match(r"\s*(end\s+)?(else\s+)?(if|case|unique case|priority case)\b", code)
        generate = not in_always and re.search(r"\bbegin\s*:", code)
        if code.strip() and not SKIP.search(code) and not generate and sites(code):
            control = in_always and (condition or CONTROL_LHS.search(lhs))
            yield number, "control" if control else "datapath", code.strip()
        if code.rstrip().endswith(";"):
            lhs = ""
        if in_always and depth <= 0 and re.search(r"\bend\b|;$", code):
            in_always = False


def quotas(sizes):
    """Share TOTAL rows over the units by size, each unit getting at least MIN_PER_UNIT."""
    fixed = {}
    while True:
        rest = {unit: size for unit, size in sizes.items() if unit not in fixed}
        left = TOTAL - MIN_PER_UNIT * len(fixed)
        exact = {unit: left * size / sum(rest.values()) for unit, size in rest.items()}
        small = [unit for unit, value in exact.items() if value < MIN_PER_UNIT]
        if not small:
            break
        fixed.update({unit: MIN_PER_UNIT for unit in small})
    share = {unit: int(value) for unit, value in exact.items()}
    for unit in sorted(exact, key=lambda unit: share[unit] - exact[unit])[:left - sum(share.values())]:
        share[unit] += 1
    return {**fixed, **share}


def shuffled(items, seed):
    # shuf reads its randomness from a file, which we derive from the seed
    source = WORK / f"random_{hashlib.sha256(seed.encode()).hexdigest()[:16]}.bin"
    if not source.exists():
        WORK.mkdir(parents=True, exist_ok=True)
        blocks = (hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(32768))
        source.write_bytes(b"".join(blocks))
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items),
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


NOTE = ("# Deliberate test bugs. Each row is a one-line fault that is only ever applied to a "
        "copy of rtl/ under build/mutants/, to check that its unit test fails.")


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def write_table(path, rows, note=NOTE):
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("w", newline="") as handle:
        handle.write(note + "\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n",
                                extrasaction="ignore")
        writer.writeheader()
        writer.writerows(rows)


def dropped_ids():
    if not DROPPED.exists():
        return set()
    with DROPPED.open(newline="") as handle:
        return {row["id"] for row in csv.DictReader(line for line in handle
                                                    if not line.startswith("#"))}


def unit_of(path):
    return next((unit for unit, files in UNITS.items() if path in files), None)


def norm(text):
    return " ".join(code_of(text).split())


def git_lines(path, commit):
    result = subprocess.run(["git", "show", f"{commit}:{path}"], cwd=ROOT, capture_output=True,
                            text=True)
    return result.stdout.splitlines() if result.returncode == 0 else None


@functools.lru_cache(maxsize=None)
def history(path):
    """Committed versions of one file, newest first, as lists of normalized lines."""
    result = subprocess.run(["git", "log", "--format=%H", "--", path], cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode:
        return []
    versions = []
    for commit in result.stdout.split():
        lines = git_lines(path, commit)
        if lines is not None:
            versions.append(tuple(norm(line) for line in lines))
    return versions


def follow(path, current, old, index):
    """Today's index of the line that held old at index in a committed version, or None.

    We take the newest committed version of the file that has old on that line and follow the
    line through a whitespace-blind diff to today's text.
    """
    for version in history(path):
        if index >= len(version) or version[index] != old:
            continue
        if version == tuple(current):
            return index
        matcher = difflib.SequenceMatcher(None, version, current, autojunk=False)
        for tag, old_start, old_end, new_start, new_end in matcher.get_opcodes():
            if not old_start <= index < old_end:
                continue
            if tag == "equal":
                return new_start + index - old_start
            found = [i for i in range(new_start, new_end) if current[i] == old]
            return found[0] if len(found) == 1 else None
        return None
    return None


def locate(path, text_lines, row):
    """Index of the line in text_lines that holds the row's old text, or None when none does."""
    old = norm(row["old"])
    current = [norm(line) for line in text_lines]
    found = [i for i, text in enumerate(current) if text == old]
    if len(found) <= 1:
        return found[0] if found else None

    # The text stands more than once, so we take the line that the diff follow lands on, or
    # else the one nearest the recorded line number, the earlier one on a tie
    index = int(row["line"]) - 1
    followed = follow(path, current, old, index)
    if followed in found:
        return followed
    return min(found, key=lambda i: (abs(i - index), i))


def apply(folder, row):
    """Write the row's fault into the copy of rtl/ in folder; return its line number or None."""
    path = folder / row["file"]
    if path.is_symlink():
        source = path.resolve()
        path.unlink()
        shutil.copyfile(source, path)
    text_lines = path.read_text().splitlines(keepends=True) if path.exists() else []
    index = locate(row["file"], text_lines, row)
    if index is None:
        return None
    line = text_lines[index]
    code = code_of(line)
    indent = line[:len(line) - len(line.lstrip())]
    text_lines[index] = indent + row["new"] + line[len(code):]
    path.write_text("".join(text_lines))
    return index + 1


def link_tree(folder, source):
    """A folder whose rtl/ holds links to the source files, so one of them can be replaced."""
    if folder.exists():
        shutil.rmtree(folder)
    (folder / "rtl").mkdir(parents=True)
    for item in (source / "rtl").iterdir():
        (folder / "rtl" / item.name).symlink_to(item.resolve())
    for name in ("dv", "include"):
        (folder / name).symlink_to((source / name).resolve())


def lint(folder, unit):
    """True when Verilator accepts the unit test's sources in folder."""
    result = subprocess.run(["verilator", "--lint-only", "--timing", "-Wno-fatal",
                             "--top-module", f"tb_{unit}", "-f", f"dv/unit/{unit}/{unit}.f"],
                            cwd=folder, capture_output=True, text=True)
    return result.returncode == 0


def check_row(row, source, name):
    """Verdict on a row before any run: "ok", "line gone" or "not built", and its line."""
    unit = unit_of(row["file"])
    folder = WORK / "check" / name
    link_tree(folder, source)
    line = apply(folder, row)
    if line is None:
        verdict = "line gone"
    else:
        verdict = "ok" if unit and lint(folder, unit) else "not built"
    shutil.rmtree(folder, ignore_errors=True)
    return verdict, line


def logic_lines(path):
    return sum(1 for line in (ROOT / path).read_text().splitlines() if code_of(line).strip())


def fill_plan(rows, pool, sizes):
    """Rows to draw per unit and kind so that the table is back at TOTAL rows.

    Each unit aims at its share of TOTAL on today's code, less the rows it keeps, and the kinds
    aim at half the table in control logic.
    """
    missing = TOTAL - len(rows)
    target = quotas(sizes)
    kept = {unit: 0 for unit in target}
    kept_control = {unit: 0 for unit in target}
    for row in rows:
        unit = unit_of(row["file"])
        if unit in kept:
            kept[unit] += 1
            kept_control[unit] += row["kind"] == "control"
    room = {unit: len(pool.get(unit, {}).get("control", []))
            + len(pool.get(unit, {}).get("datapath", [])) for unit in target}

    # Rows per unit, first up to MIN_PER_UNIT, then the units furthest below their share
    share = {unit: 0 for unit in target}
    for _ in range(missing):
        open_units = [unit for unit in target if share[unit] < room[unit]]
        if not open_units:
            break
        unit = min(open_units, key=lambda unit: (kept[unit] + share[unit] >= MIN_PER_UNIT,
                                                 kept[unit] + share[unit] - target[unit],
                                                 -sizes[unit], unit))
        share[unit] += 1

    # Control rows, the units with the fewest control rows for their size first
    control_missing = max(0, TOTAL // 2 - sum(kept_control.values()))
    control = {unit: 0 for unit in target}
    for _ in range(control_missing):
        open_units = [unit for unit in target if control[unit] < share[unit]
                      and control[unit] < len(pool.get(unit, {}).get("control", []))]
        if not open_units:
            break
        unit = min(open_units, key=lambda unit: ((kept_control[unit] + control[unit])
                                                 / (kept[unit] + share[unit]), unit))
        control[unit] += 1
    return {unit: {"control": control[unit], "datapath": share[unit] - control[unit]}
            for unit in target if share[unit]}


def draw(args):
    rows = read_table()
    seed = f"{SEED}:{len(rows)}"
    units = list(UNITS)

    # Lines that already carry a row, where they are today
    taken = set()
    for row in rows:
        path = ROOT / row["file"]
        if path.exists():
            index = locate(row["file"], path.read_text().splitlines(), row)
            taken.add((row["file"], int(row["line"]) if index is None else index + 1))

    # Candidate lines per unit and kind
    pool = {}
    for unit in units:
        for path in UNITS[unit]:
            if not (ROOT / path).exists():
                continue
            for number, kind, code in candidates(path):
                if (path, number) not in taken:
                    pool.setdefault(unit, {}).setdefault(kind, []).append(f"{path}:{number}")
    sizes = {unit: sum(logic_lines(path) for path in UNITS[unit] if (ROOT / path).exists())
             for unit in units}
    if args.fill:
        plan = fill_plan(rows, pool, sizes)
    else:
        share = quotas(sizes)
        plan = {}
        odd = 0
        for unit in units:
            control = share[unit] // 2 + (share[unit] % 2) * odd
            odd ^= share[unit] % 2
            plan[unit] = {"control": control, "datapath": share[unit] - control}

    # Shuffled lines, each with its fault; a fault that Verilator rejects passes its turn on
    next_id = max((int(number) for number in {row["id"] for row in rows} | dropped_ids()),
                  default=0) + 1
    snapshot = WORK / "draw"
    link_tree(snapshot, ROOT)
    orders = {(unit, kind): shuffled(pool.get(unit, {}).get(kind, []), f"{seed}:{unit}:{kind}")
              for unit, kinds in plan.items() for kind in kinds}
    wanted = {(unit, kind): count for unit, kinds in plan.items() for kind, count in kinds.items()}
    chosen = {key: [] for key in wanted}
    while any(wanted[key] > len(chosen[key]) and orders[key] for key in wanted):
        batch = []
        for key in wanted:
            take = wanted[key] - len(chosen[key])
            batch += [(key, entry) for entry in orders[key][:take]]
            orders[key] = orders[key][take:] if take > 0 else orders[key]
        drawn = []
        for (unit, kind), entry in batch:
            path, number = entry.rsplit(":", 1)
            text = (ROOT / path).read_text().splitlines()[int(number) - 1]
            code = code_of(text).strip()
            start, end, replacement = random.Random(f"{seed}:{entry}").choice(sites(code))
            drawn.append({"file": path, "line": number, "kind": kind, "old": code,
                          "new": code[:start] + replacement + code[end:],
                          "test": unit_of(path), "waiver": ""})
        with concurrent.futures.ThreadPoolExecutor(JOBS) as workers:
            verdicts = list(workers.map(
                lambda pair: check_row(pair[1], snapshot, f"draw{pair[0]}"), enumerate(drawn)))
        for (key, _), row, (verdict, _) in zip(batch, drawn, verdicts):
            if verdict == "ok":
                chosen[key].append(row)
            else:
                print(f"skip {verdict:<9} {row['file']}:{row['line']}  {row['new']}")
    new_rows = [row for key in wanted for row in chosen[key]]
    for row in new_rows:
        row["id"] = str(next_id)
        next_id += 1
    write_table(TABLE, rows + new_rows)
    for row in new_rows:
        print(f"{row['id']:>3} {row['kind']:<8} {row['file']}:{row['line']}  {row['new']}")
    if len(rows) + len(new_rows) < TOTAL and args.fill:
        print(f"draw: only {len(rows) + len(new_rows)} rows, too few candidate lines")
        return 1
    return 0


def prune(args):
    """Drop the rows whose line is gone or whose fault Verilator rejects on today's sources."""
    rows = read_table()
    snapshot = WORK / "prune"
    link_tree(snapshot, ROOT)
    with concurrent.futures.ThreadPoolExecutor(JOBS) as workers:
        verdicts = list(workers.map(lambda row: check_row(row, snapshot, f"prune{row['id']}"),
                                    rows))

    # A C++ compile error shows only in a run, so the last run's "not built" also counts
    # when it was made on the same sources
    last = {}
    if REPORT.exists() and (WORK / "report.digest").exists() \
            and (WORK / "report.digest").read_text().strip() == digest(ROOT):
        with REPORT.open(newline="") as handle:
            last = {row["id"]: row["verdict"] for row in csv.DictReader(handle)}
    keep, gone = [], []
    for row, (verdict, line) in zip(rows, verdicts):
        if verdict == "ok" and last.get(row["id"]) == "not built":
            verdict = "not built"
        if verdict == "ok":
            keep.append(row)
        else:
            gone.append({**row, "waiver": verdict})
            print(f"dropped m{row['id']} {verdict:<9} {row['file']}:{row['line']}  {row['old']}")
    if gone:
        earlier = []
        if DROPPED.exists():
            with DROPPED.open(newline="") as handle:
                earlier = list(csv.DictReader(line for line in handle
                                              if not line.startswith("#")))
        write_table(DROPPED, earlier + gone, "# Rows that left the table, with the reason in "
                    "the last column")
        write_table(TABLE, keep)
    print(f"prune: {len(keep)} rows kept, {len(gone)} dropped")
    return 0


def digest(source):
    """Hash of the RTL and unit test sources that a run sees."""
    total = hashlib.sha256()
    for folder in ("rtl", "dv/unit", "dv/sva", "include"):
        for path in sorted((source / folder).rglob("*")):
            if path.is_file():
                total.update(str(path.relative_to(source)).encode() + path.read_bytes())
    return total.hexdigest()


def sources_of(obj):
    """Content hash and time stamp of every file that Verilator writes into obj."""
    found = {}
    for path in obj.iterdir():
        if path.is_file() and path.suffix in (".cpp", ".h", ".mk"):
            found[path.name] = (hashlib.sha256(path.read_bytes()).digest(), path.stat().st_mtime_ns)
    return found


def build(folder, unit, base=None):
    """Verilate and compile one unit test in folder; True when it built.

    With base, the objects of the unmutated build are copied in first, and every generated
    file that came out the same gets its old time stamp back, so that make recompiles only the
    files that the fault changed.
    """
    obj = folder / f"obj_{unit}"
    if obj.exists():
        shutil.rmtree(obj)
    before = {}
    if base is not None:
        shutil.copytree(base, obj, symlinks=True)
        before = sources_of(obj)
    logs = []
    verilate = subprocess.run(VERILATOR + ["--top-module", f"tb_{unit}", "--Mdir", obj.name,
                                           "-o", f"Vtb_{unit}", "-f", f"dv/unit/{unit}/{unit}.f"],
                              cwd=folder, capture_output=True, text=True)
    logs.append(verilate.stdout + verilate.stderr)
    ok = verilate.returncode == 0
    if ok:
        for name, (content, stamp) in sources_of(obj).items():
            if name in before and before[name][0] == content:
                os.utime(obj / name, ns=(before[name][1], before[name][1]))
        if base is None:
            # Every unit links the same Verilator runtime, so it is compiled once
            RUNTIME_READY.wait()
            for path in RUNTIME.glob("verilated*.[od]"):
                shutil.copyfile(path, obj / path.name)
        compile_run = subprocess.run(["make", "-C", str(obj), "-f", f"Vtb_{unit}.mk",
                                      "-j", str(MAKE_JOBS), f"Vtb_{unit}"] + OPT,
                                     capture_output=True, text=True)
        logs.append(compile_run.stdout + compile_run.stderr)
        ok = compile_run.returncode == 0
    (folder / f"{unit}.build.log").write_text("".join(logs))
    return ok


def build_runtime(unit, source):
    """Compile the Verilator runtime objects once, from the model of one unit test."""
    obj = RUNTIME / "obj"
    try:
        verilate = subprocess.run(VERILATOR + ["--top-module", f"tb_{unit}", "--Mdir", str(obj),
                                               "-o", f"Vtb_{unit}", "-f",
                                               f"dv/unit/{unit}/{unit}.f"],
                                  cwd=source, capture_output=True, text=True)
        names = [f"{name}.o" for name in ("verilated", "verilated_timing", "verilated_threads")]
        if verilate.returncode == 0 and subprocess.run(
                ["make", "-C", str(obj), "-f", f"Vtb_{unit}.mk", "-j", str(len(names))]
                + names + OPT, capture_output=True, text=True).returncode == 0:
            for path in obj.glob("verilated*.[od]"):
                shutil.copyfile(path, RUNTIME / path.name)
    finally:
        RUNTIME_READY.set()


def simulate(folder, unit, timeout, base=None, keep=False):
    """Build and run one unit test in a prepared folder and return (verdict, seconds)."""
    obj = folder / f"obj_{unit}"
    log = folder / f"{unit}.log"
    if not build(folder, unit, base):
        shutil.rmtree(obj, ignore_errors=True)
        return "not built", 0.0
    began = time.monotonic()
    try:
        run = subprocess.run([str(obj / f"Vtb_{unit}")] + PLUSARGS, cwd=folder,
                             capture_output=True, text=True, timeout=timeout)
        output = run.stdout + run.stderr
    except subprocess.TimeoutExpired as expired:
        partial = expired.stdout or b""
        if isinstance(partial, bytes):
            partial = partial.decode(errors="replace")
        log.write_text(partial + "\nwall-clock time-out\n")
        shutil.rmtree(obj, ignore_errors=True)
        return "timed out", timeout
    seconds = time.monotonic() - began
    log.write_text(output)
    if not keep:
        shutil.rmtree(obj, ignore_errors=True)
    # Verilator appends its own report lines, each starting with "- "
    lines = [line.strip() for line in output.splitlines() if line.strip()
             and not line.startswith("- ")]
    if "TEST FAILED" in output or re.search(r"Assertion failed|%Error|%Fatal", output):
        return "killed", seconds
    if run.returncode == 0 and lines and lines[-1] == "TEST PASSED":
        return "survived", seconds
    return "no verdict", seconds


def run_mutant(row, snapshot, limits):
    folder = WORK / f"m{row['id']}"
    link_tree(folder, snapshot)
    line = apply(folder, row)
    if line is None:
        return "line gone", row["test"], row["line"], 0.0
    unit = row["test"]
    began = time.monotonic()
    verdict, _ = simulate(folder, unit, limits[unit], WORK / "base" / unit / f"obj_{unit}")
    return verdict, unit, line, time.monotonic() - began


def run(args):
    began = time.monotonic()
    table = read_table()
    wanted = set(UNITS) if args.units is None else set(args.units)
    rows = [row for row in table if row["test"] in wanted]
    units = sorted({row["test"] for row in rows})

    # One snapshot of the sources, so that edits made during the run do not mix in
    snapshot = WORK / "snapshot"
    if snapshot.exists():
        shutil.rmtree(snapshot)
    for name in ("rtl", "dv", "include"):
        shutil.copytree(ROOT / name, snapshot / name)

    # Unmutated unit tests, the largest first, and each unit's mutants queued as soon as its
    # own test has passed, so that small units do not wait for the large ones
    units.sort(key=lambda unit: -sum((snapshot / line).stat().st_size for line in
                                     (snapshot / f"dv/unit/{unit}/{unit}.f").read_text().split()
                                     if line.endswith(".sv")))
    limits = {}
    failing = []
    results = {}
    if RUNTIME.exists():
        shutil.rmtree(RUNTIME)
    RUNTIME.mkdir(parents=True)
    RUNTIME_READY.clear()
    runtime = threading.Thread(target=build_runtime, args=(units[-1], snapshot))
    runtime.start()

    def base(unit):
        folder = WORK / "base" / unit
        link_tree(folder, snapshot)
        return simulate(folder, unit, 900, keep=True)

    with concurrent.futures.ThreadPoolExecutor(JOBS) as workers:
        bases = {workers.submit(base, unit): unit for unit in units}
        queued = {}
        for done in concurrent.futures.as_completed(bases):
            unit = bases[done]
            verdict, seconds = done.result()
            print(f"base {unit:<8} {'passes' if verdict == 'survived' else verdict}"
                  f" ({seconds:.0f} s)", flush=True)
            limits[unit] = max(120, 5 * seconds + 60)
            if verdict != "survived":
                failing.append(unit)
            else:
                for row in rows:
                    if row["test"] == unit:
                        queued[row["id"]] = workers.submit(run_mutant, row, snapshot, limits)
        for number, future in queued.items():
            results[number] = future.result()
    runnable = [row for row in rows if row["id"] in results]

    # Report
    counts = {}
    bad = []
    # A waiver that starts with "equivalent" names its proof and is not counted
    reasons = [row["waiver"].strip() for row in table]
    waived = sum(1 for reason in reasons if reason and not reason.startswith("equivalent"))
    report = []
    records = []
    for row in rows:
        if row["id"] not in results:
            report.append(f"m{row['id']:<3} {'not run':<10} {row['test']:<8} "
                          f"unit test fails unmutated")
            records.append({"id": row["id"], "verdict": "not run", "test": row["test"],
                            "line": row["line"], "seconds": 0})
            continue
        verdict, unit, line, seconds = results[row["id"]]
        reason = row["waiver"].strip()
        if verdict == "survived" and reason:
            verdict = "waived"
            if reason.startswith("equivalent"):
                # The proof is run again, so that a waiver cannot outlive the code it covers
                passed, detail = prove_row(row)
                verdict = "equivalent" if passed else "survived"
                if not passed:
                    print(f"m{row['id']}: equivalence not proved ({detail})")
        counts[verdict] = counts.get(verdict, 0) + 1
        report.append(f"m{row['id']:<3} {verdict:<10} {unit:<8} {seconds:4.0f} s  "
                      f"{row['file']}:{line}  {row['new']}")
        records.append({"id": row["id"], "verdict": verdict, "test": unit, "line": line,
                        "seconds": f"{seconds:.0f}"})
        if verdict in ("survived", "timed out", "no verdict"):
            bad.append(row["id"])
    summary = ", ".join(f"{counts.get(key, 0)} {key}" for key in
                        ("killed", "survived", "equivalent", "waived", "not built", "line gone",
                         "timed out", "no verdict"))
    report.append(f"mutants: {len(rows)} rows, {summary}, {len(rows) - len(runnable)} not run, "
                  f"{len(table) - len(rows)} outside the selected units, "
                  f"{time.monotonic() - began:.0f} s")
    (WORK / "report.txt").write_text("\n".join(report) + "\n")
    with REPORT.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=["id", "verdict", "test", "line", "seconds"],
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(records)
    (WORK / "report.digest").write_text(digest(snapshot) + "\n")
    print("\n".join(report))
    if waived > MAX_WAIVED:
        print(f"mutants: {waived} rows waived, at most {MAX_WAIVED} allowed")
    if len(table) < TOTAL:
        print(f"mutants: the table holds {len(table)} rows, not {TOTAL}")
    return 1 if bad or failing or waived > MAX_WAIVED or len(table) < TOTAL else 0


def prove_row(row):
    """Run the row's eqy check, gold from rtl/ and gate from a copy with the fault in it."""
    config = ROOT / f"dv/mutants/m{row['id']}.eqy"
    if not config.exists():
        return False, f"no {config.relative_to(ROOT)}"
    folder = WORK / "prove" / f"m{row['id']}"
    link_tree(folder, ROOT)
    (folder / "gold").symlink_to((ROOT / "rtl").resolve())
    if apply(folder, row) is None:
        return False, "line gone"
    result = subprocess.run(["eqy", "-f", "-j", "2", "-d", "work", str(config)], cwd=folder,
                            capture_output=True, text=True)
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    passed = result.returncode == 0 and "DONE (PASS" in result.stdout
    return passed, str((folder / "eqy.log").relative_to(ROOT))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append freshly drawn rows to the table")
    draw_parser.add_argument("--fill", action="store_true",
                             help="draw only the rows that bring the table back to 30")
    commands.add_parser("prune", help="drop rows whose line is gone or that do not build")
    run_parser = commands.add_parser("run", help="apply every row to a copy and run its test")
    run_parser.add_argument("--units", nargs="*", help="run only rows whose tests are these")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prune": prune}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
