#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/table.csv and run them on copies."""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import random
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.csv"
WORK = ROOT / "build/mutants"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "waiver"]
TOTAL = 30
MIN_PER_UNIT = 3
MAX_WAIVED = 2

# Mutated files by unit, and the unit tests that run against them
UNITS = {
    "keyarb": ["rtl/brl_key.sv", "rtl/brl_slot_arb.sv"],
    "pipe": ["rtl/brl_lpm_pipe.sv", "rtl/brl_lpm_level.sv"],
    "probe": ["rtl/brl_acl_probe.sv"],
    "acl_upd": ["rtl/brl_acl_upd.sv", "rtl/brl_acl_clean.sv"],
    "lpm_upd": ["rtl/brl_lpm_upd.sv", "rtl/brl_lpm_plan.sv", "rtl/brl_lpm_copy.sv",
                "rtl/brl_lpm_host.sv", "rtl/brl_alloc.sv", "rtl/brl_alloc_bank.sv"],
    "cmd": ["rtl/brl_cmd.sv", "rtl/brl_cmd_regs.sv"],
}

VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-O2",
             "-CFLAGS", "-O1", "-j", "4"]
PLUSARGS = ["+SEED=11", "+verilator+seed+11", "+verilator+rand+reset+2"]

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


def unit_of(path):
    return next(unit for unit, files in UNITS.items() if path in files)


def tests_of(path):
    return ["alloc", "lpm_upd"] if "brl_alloc" in path else [unit_of(path)]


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

    # Nothing left of a statement's own assignment, so the target stays the same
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


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        return list(csv.DictReader(handle))


def draw(args):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    seed = f"{args.seed}:{len(rows)}"
    units = [unit for unit in UNITS if not args.units or unit in args.units]

    # Candidate lines per unit and kind
    pool = {}
    for unit in units:
        for path in UNITS[unit]:
            if not (ROOT / path).exists():
                continue
            for number, kind, code in candidates(path):
                if (path, number) not in taken:
                    pool.setdefault(unit, {}).setdefault(kind, []).append(f"{path}:{number}")
    sizes = {unit: sum(len(code_of(line).strip()) > 0 for path in UNITS[unit]
                       if (ROOT / path).exists()
                       for line in (ROOT / path).read_text().splitlines())
             for unit in pool}
    if args.fill:
        # Refill to TOTAL rows: each unit's share on today's code, less the rows it keeps
        kept = {}
        for row in rows:
            kept[unit_of(row["file"])] = kept.get(unit_of(row["file"]), 0) + 1
        target = quotas(sizes)
        share = {unit: max(0, target[unit] - kept.get(unit, 0)) for unit in pool}
        missing = TOTAL - len(rows)
        for unit in sorted(share, key=lambda unit: -share[unit]):
            while sum(share.values()) > missing and share[unit] > 0:
                share[unit] -= 1
        for unit in sorted(pool, key=lambda unit: kept.get(unit, 0) - target[unit]):
            if sum(share.values()) < missing:
                share[unit] += 1
    elif args.count == TOTAL:
        share = quotas(sizes)
    else:
        share = {u: args.count for u in pool}

    # Half the rows in control logic, alternating the odd one between units
    picked = []
    odd = 0
    for unit in pool:
        control = share[unit] // 2
        if share[unit] % 2:
            control += odd
            odd ^= 1
        for kind, count in (("control", control), ("datapath", share[unit] - control)):
            lines = shuffled(pool[unit].get(kind, []), f"{seed}:{unit}:{kind}")
            picked += [(kind, line) for line in lines[:count]]

    # Fault per line, chosen from its operator sites
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    new_rows = []
    for kind, entry in picked:
        path, number = entry.rsplit(":", 1)
        text = (ROOT / path).read_text().splitlines()[int(number) - 1]
        code = code_of(text).strip()
        start, end, replacement = random.Random(f"{seed}:{entry}").choice(sites(code))
        new_rows.append({"id": next_id, "file": path, "line": number, "kind": kind, "old": code,
                         "new": code[:start] + replacement + code[end:],
                         "test": " ".join(tests_of(path)), "waiver": ""})
        next_id += 1

    TABLE.parent.mkdir(parents=True, exist_ok=True)
    fresh = not TABLE.exists()
    with TABLE.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        if fresh:
            writer.writeheader()
        writer.writerows(new_rows)
    for row in new_rows:
        print(f"{row['id']:>3} {row['kind']:<8} {row['file']}:{row['line']}  {row['new']}")
    return 0


def prune(args):
    """Drop the rows that the last run found not built or with their line gone."""
    report = (WORK / "report.txt").read_text().splitlines()
    gone = {line.split()[0][1:] for line in report
            if line.startswith("m") and line.split()[1] in ("line", "not")
            and not line.split()[1:3] == ["not", "run"]}
    rows = read_table()
    keep = [row for row in rows if row["id"] not in gone]
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(keep)
    for row in rows:
        if row["id"] in gone:
            print(f"dropped m{row['id']} {row['file']}:{row['line']}")
    return 0


def prepare(folder, snapshot):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(snapshot / "rtl", folder / "rtl")
    for name in ("dv", "include"):
        (folder / name).symlink_to(snapshot / name)


def simulate(folder, unit, timeout):
    """Build and run one unit test in a prepared folder and return (verdict, seconds)."""
    obj = folder / f"obj_{unit}"
    log = folder / f"{unit}.log"
    build = subprocess.run(VERILATOR + ["--top-module", f"tb_{unit}", "--Mdir", str(obj),
                                        "-o", f"Vtb_{unit}", "-f", f"dv/unit/{unit}/{unit}.f"],
                           cwd=folder, capture_output=True, text=True)
    (folder / f"{unit}.build.log").write_text(build.stdout + build.stderr)
    if build.returncode:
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
    shutil.rmtree(obj, ignore_errors=True)
    # Verilator appends its own report lines, each starting with "- "
    lines = [line.strip() for line in output.splitlines() if line.strip()
             and not line.startswith("- ")]
    if "TEST FAILED" in output or re.search(r"Assertion failed|%Error|%Fatal", output):
        return "killed", seconds
    if run.returncode == 0 and lines and lines[-1] == "TEST PASSED":
        return "survived", seconds
    return "no verdict", seconds


def locate(text_lines, row):
    """Line index holding the row's old text: its own line, or its only copy if the file moved."""
    index = int(row["line"]) - 1
    if index < len(text_lines) and code_of(text_lines[index]).strip() == row["old"]:
        return index
    matches = [i for i, text in enumerate(text_lines) if code_of(text).strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def run_mutant(row, snapshot, limits):
    folder = WORK / f"m{row['id']}"
    prepare(folder, snapshot)
    path = folder / row["file"]
    text_lines = path.read_text().splitlines(keepends=True) if path.exists() else []
    index = locate(text_lines, row)
    if index is None:
        return "line gone", "", row["line"]
    line = text_lines[index]
    code = code_of(line)
    indent = line[:len(line) - len(line.lstrip())]
    text_lines[index] = indent + row["new"] + line[len(code):]
    path.write_text("".join(text_lines))
    for unit in row["test"].split():
        verdict, _ = simulate(folder, unit, limits[unit])
        if verdict != "survived":
            break
    return verdict, unit, index + 1


def run(args):
    table = [row for row in read_table() if not args.ids or int(row["id"]) in args.ids]
    wanted = set(UNITS) | {"alloc"} if args.units is None else set(args.units)
    rows = [row for row in table if set(row["test"].split()) <= wanted]
    units = sorted({unit for row in rows for unit in row["test"].split()})
    if args.base_only:
        units = sorted(wanted)
    jobs = min(4, os.cpu_count() or 1)

    # One snapshot of the sources, so that edits made during the run do not mix in
    snapshot = WORK / "snapshot"
    if snapshot.exists():
        shutil.rmtree(snapshot)
    for name in ("rtl", "dv", "include"):
        shutil.copytree(ROOT / name, snapshot / name)

    # Unmutated unit tests
    limits = {}
    failing = []
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        def base(unit):
            folder = WORK / "base" / unit
            prepare(folder, snapshot)
            return simulate(folder, unit, 900)
        for unit, (verdict, seconds) in zip(units, pool.map(base, units)):
            print(f"base {unit:<8} {'passes' if verdict == 'survived' else verdict}"
                  f" ({seconds:.0f} s)")
            limits[unit] = max(120, 5 * seconds + 60)
            if verdict != "survived":
                failing.append(unit)
    if args.base_only:
        return 1 if failing else 0
    runnable = [row for row in rows if not set(row["test"].split()) & set(failing)]

    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        results = list(pool.map(lambda row: run_mutant(row, snapshot, limits), runnable))

    # Report
    counts = {}
    bad = []
    # A waiver that starts with "equivalent" names its proof and is not counted
    reasons = [row["waiver"].strip() for row in table]
    waived = sum(1 for reason in reasons if reason and not reason.startswith("equivalent"))
    report = []
    for row, (verdict, unit, line) in zip(runnable, results):
        reason = row["waiver"].strip()
        if verdict == "survived" and reason:
            verdict = "equivalent" if reason.startswith("equivalent") else "waived"
        counts[verdict] = counts.get(verdict, 0) + 1
        report.append(f"m{row['id']:<3} {verdict:<10} {unit:<8} "
                      f"{row['file']}:{line}  {row['new']}")
        if verdict in ("survived", "timed out", "no verdict"):
            bad.append(row["id"])
    for row in rows:
        if row not in runnable:
            report.append(f"m{row['id']:<3} {'not run':<10} {row['test']:<8} "
                          f"unit test fails unmutated")
    summary = ", ".join(f"{counts.get(key, 0)} {key}" for key in
                        ("killed", "survived", "equivalent", "waived", "not built", "line gone",
                         "timed out", "no verdict"))
    report.append(f"mutants: {summary}, {len(rows) - len(runnable)} not run, "
                  f"{len(table) - len(rows)} outside the selected units")
    (WORK / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    if waived > MAX_WAIVED:
        print(f"mutants: {waived} rows waived, at most {MAX_WAIVED} allowed")
    return 1 if bad or failing or waived > MAX_WAIVED else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append freshly drawn rows to the table")
    draw_parser.add_argument("--seed", default="11")
    draw_parser.add_argument("--count", type=int, default=TOTAL,
                             help="rows in all, or rows per unit when not the default")
    draw_parser.add_argument("--units", nargs="*", help="draw only for these units")
    draw_parser.add_argument("--fill", action="store_true",
                             help="draw only the rows that bring the table back to 30")
    commands.add_parser("prune", help="drop rows the last run found not built or line gone")
    run_parser = commands.add_parser("run", help="apply every row to a copy and run its test")
    run_parser.add_argument("--units", nargs="*", help="run only rows whose tests are these")
    run_parser.add_argument("--ids", nargs="*", type=int)
    run_parser.add_argument("--base-only", action="store_true",
                            help="only build and run the unmutated unit tests")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prune": prune}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
