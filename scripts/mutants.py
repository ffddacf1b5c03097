#!/usr/bin/env python3
"""Draw one-line RTL faults and run each on a copy of the design against its test.

draw: lines are drawn with shuf from the RTL of the named units and each gets
the first fault of the fixed operator list that applies to it. New rows are
appended to the table; rows are never rewritten.
run: every row whose unit is enabled is applied to a copy of rtl/, syn/ and dv/ and
its test is run there. The fault is killed when the test fails (assertion,
check or cycle watchdog). A build error or a wall-clock time-out is not a kill.
"""
import argparse
import hashlib
import concurrent.futures as cf
import os
import re
import shutil
import subprocess
import sys

from jobslots import Slots

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![->=])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<=\w|\)|\]) \+ (?=\w|\()", " - "),
    ("minus-to-plus", r"(?<=\w|\)|\]) - (?=\w|\()", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("invert-if", r"if \((.*)\) begin", r"if (!(\1)) begin"),
]

CONTROL_WORDS = re.compile(r"valid|ready|state|\bif\b|\bcase\b|ptr|count|full|empty|credit|last|grant|busy|done")
HEADER_FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]


def candidate_lines(path):
    lines = open(path).read().split("\n")
    out = []
    in_checks = False
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        if in_checks:
            if stripped.startswith("`endif"):
                in_checks = False
            continue
        if not stripped or stripped.startswith("//") or stripped.startswith("import "):
            continue
        if re.match(r"(module|endmodule|input|output|logic|localparam|parameter|typedef|function|end|begin|always|assign\s+\w+\s*=\s*'0)", stripped):
            continue
        code = stripped.split("//", 1)[0]
        for name, pattern, repl in OPERATORS:
            if re.search(pattern, code):
                out.append((number, text, name))
                break
    return out


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                rows.append(dict(zip(HEADER_FIELDS, line.rstrip("\n").split("\t"))))
    return rows


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    units = [item.split("=", 1) for item in args.unit]
    # shuf reads its random bytes from a file: expand the seed text by SHA-256 in counter mode
    source = os.path.join(args.build, "random-source")
    os.makedirs(args.build, exist_ok=True)
    with open(source, "wb") as handle:
        for counter in range(4096):
            handle.write(hashlib.sha256(("%s/%d" % (args.seed, counter)).encode()).digest())
    new_rows = []
    next_id = len(rows) + 1
    for unit, spec in units:
        test, files = spec.split(":", 1)
        pool = []
        for path in files.split(","):
            for number, text, op in candidate_lines(path):
                if (path, str(number)) in taken:
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                pool.append("%s\t%d\t%s\t%s" % (path, number, kind, op))
        shuffled = subprocess.run(["shuf", "--random-source=" + source],
                                  input="\n".join(pool) + "\n", text=True,
                                  stdout=subprocess.PIPE, check=True).stdout.split("\n")
        control = [line for line in shuffled if "\tcontrol\t" in line][: (args.per_unit + 1) // 2]
        data = [line for line in shuffled if "\tdata\t" in line][: args.per_unit - len(control)]
        for line in control + data:
            path, number, kind, op = line.split("\t")
            text = open(path).read().split("\n")[int(number) - 1]
            pattern, repl = [(p, r) for n, p, r in OPERATORS if n == op][0]
            new_text = re.sub(pattern, repl, text, count=1)
            new_rows.append({"id": "M%02d" % next_id, "unit": unit, "file": path, "line": number,
                             "class": kind, "operator": op, "old": text.strip(),
                             "new": new_text.strip(), "test": test})
            next_id += 1
    write_header = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if write_header:
            handle.write("# Deliberate test bugs: one-line faults applied to a copy of the RTL, never to the product.\n")
            handle.write("# " + "\t".join(HEADER_FIELDS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[field] for field in HEADER_FIELDS) + "\n")
    print("%d rows added" % len(new_rows))


def apply_row(row, root):
    path = os.path.join(root, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved: take the nearest line with the same text
        found = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not found:
            return False
        index = min(found, key=lambda number: abs(number - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return True


def run_one(row, tests, build, sim, timeout, slots):
    with slots.slot():
        return run_mutant(row, tests, build, sim, timeout)


def run_mutant(row, tests, build, sim, timeout):
    work = os.path.abspath(os.path.join(build, row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv", "syn"):
        shutil.copytree(folder, os.path.join(work, folder))
    if not apply_row(row, work):
        return row["id"], "LINE GONE", ""
    top, filelist, seed, plusargs = tests[row["test"]]
    command = sim.split() + ["-f", filelist, "--top", top, "--seed", seed] + plusargs
    check = sim.split() + ["-f", filelist, "--top", top, os.environ.get("SIM_COMPILE_ONLY_OPT", "--lint-only")]
    log = os.path.join(work, "run.log")
    built = subprocess.run(check, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if built.returncode != 0:
        open(log, "w").write(built.stdout)
        return row["id"], "BUILD ERROR", log
    try:
        proc = subprocess.run(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "TIMEOUT", ""
    open(log, "w").write(proc.stdout)
    if re.search(r"^\s*PASS\b", proc.stdout, re.M) and proc.returncode == 0:
        return row["id"], "SURVIVED", log
    return row["id"], "killed", log


def run(args):
    rows = read_table(args.table)
    enabled = set(open(args.enabled).read().split()) if args.enabled else None
    tests = {}
    for line in open(args.tests):
        words = line.split("#", 1)[0].split()
        if words:
            tests[words[0]] = (words[1], words[2], words[3], words[4:])
    sim = os.environ.get("SIM_RUN")
    if not sim:
        sys.exit("SIM_RUN is not set")
    selected = [row for row in rows if enabled is None or row["unit"] in enabled]
    if not selected:
        sys.exit("no mutants selected")
    waived = {}
    if args.waivers and os.path.exists(args.waivers):
        for line in open(args.waivers):
            words = line.split("#", 1)[0].split(None, 1)
            if words:
                waived[words[0]] = words[1].strip() if len(words) > 1 else ""
    bad = []
    slots = Slots(args.jobs)
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, row, tests, args.build, sim, args.timeout, slots): row
                   for row in selected}
        for future in cf.as_completed(futures):
            row = futures[future]
            ident, result, log = future.result()
            note = ""
            if result != "killed":
                if result == "SURVIVED" and ident in waived:
                    note = " (waived: %s)" % waived[ident]
                else:
                    bad.append(ident)
            print("%s %-8s %-40s %s%s" % (ident, row["unit"], row["test"], result, note), flush=True)
    print("%d mutants, %d not killed and not waived" % (len(selected), len(bad)))
    sys.exit(1 if bad else 0)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--table", required=True)
    p_draw.add_argument("--per-unit", type=int, default=4)
    p_draw.add_argument("--seed", required=True, help="text that seeds the draw")
    p_draw.add_argument("--build", default="build/mutants")
    p_draw.add_argument("--unit", action="append", required=True,
                        help="unit=test:file[,file...]")
    p_run = sub.add_parser("run")
    p_run.add_argument("--table", required=True)
    p_run.add_argument("--tests", required=True, help="test name, top, file list, seed, plusargs")
    p_run.add_argument("--enabled", help="units whose rows run")
    p_run.add_argument("--waivers")
    p_run.add_argument("--build", default="build/mutants")
    p_run.add_argument("--timeout", type=int, default=900)
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                       help="mutants at once, each also a job of make's jobserver when there is one")
    args = parser.parse_args()
    draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    main()
