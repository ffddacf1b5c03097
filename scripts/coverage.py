#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the test plan's cover points with Verilator."""
import argparse
import concurrent.futures as cf
import heapq
import os
import re
import shlex
import subprocess
import sys
import threading
import time

from jobslots import Slots

# The RTL sets no time unit and the testbenches do; --timescale gives the RTL theirs rather than a
# warning of the mix.
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--timescale", "1ns/1ps",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
]
PASS_LINE = re.compile(r"^\s*PASS\b", re.M)


def read_list(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append(shlex.split(line))
    return rows


def files_of(filelists):
    names = []
    for filelist in filelists:
        for words in read_list(filelist):
            names += [word for word in words if word.endswith((".sv", ".v", ".svh"))]
    return names


def reads_seed(sources):
    for name in sources:
        if name.startswith("dv/") and os.path.exists(name):
            with open(name) as handle:
                if '$value$plusargs("seed=' in handle.read():
                    return True
    return False


# BUILD AND RUN
def optimization_makefile(obj, top, optimize, class_optimize):
    """Make settings that compile the RTL at one level and testbench classes at another.

    Verilator's makefile puts OPT_FAST, OPT_SLOW and OPT_GLOBAL ahead of the other flags, and
    a file read after it may set them for one object. An object counts as testbench class code
    when its source, or a source that its group includes, holds a class (named __Vclpkg).
    """
    lines = ["OPT_FAST = " + optimize, "OPT_SLOW = " + class_optimize, "OPT_GLOBAL = " + optimize]
    with open(os.path.join(obj, "V%s_classes.mk" % top)) as handle:
        listed = re.findall(r"^\s+(V\S+) \\$", handle.read(), re.M)
    for name in listed:
        source = os.path.join(obj, name + ".cpp")
        with open(source) as handle:
            text = handle.read()
        if "__Vclpkg" in name or re.search(r'#include "[^"]*__Vclpkg[^"]*"', text):
            # The precompiled header must match the level, so take the one of the slow code
            lines.append("%s.o: OPT_FAST = %s" % (name, class_optimize))
            lines.append("%s.o: VK_PCH_I_FAST = $(VK_PCH_I_SLOW)" % name)
            lines.append("%s.o: $(VK_PCH_H).slow.gch" % name)
    path = os.path.join(obj, "coverage_optimize.mk")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return os.path.basename(path)


def build(job, build_dir, flags, jobs, optimize, class_optimize, shared):
    top, filelists = job
    key = top + "".join("_" + os.path.dirname(f).replace("/", "_") for f in filelists)
    obj = os.path.join(build_dir, "obj", key)
    log = os.path.join(build_dir, "logs", "build_" + key + ".log")
    command = ["verilator"] + VERILATOR_FLAGS + flags + ["--build-jobs", str(jobs), "-j", str(jobs), "--Mdir", obj,
                                                          "--top-module", top]
    for filelist in filelists:
        command += ["-f", filelist]
    start = time.time()
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(c) for c in command) + "\n")
        handle.flush()
        code = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode
        if code == 0:
            settings = optimization_makefile(obj, top, optimize, class_optimize)
            make = ["make", "-C", obj, "-f", "V%s.mk" % top, "-f", settings]
            # Under make's jobserver the compile takes its further jobs from there
            make += [] if shared else ["-j", str(jobs)]
            handle.write(" ".join(shlex.quote(c) for c in make) + "\n")
            handle.flush()
            code = subprocess.run(make, stdout=handle, stderr=subprocess.STDOUT).returncode
    binary = os.path.join(obj, "V" + top)
    ok = code == 0 and os.path.exists(binary)
    return job, ok, binary, time.time() - start, log


def run(test, binary, build_dir, timeout):
    name, seed, plusargs, seed_plusarg = test
    dat = os.path.join(build_dir, "dat", name + ".dat")
    log = os.path.join(build_dir, "logs", "run_" + name + ".log")
    if os.path.exists(dat):
        os.remove(dat)
    command = [binary, "+verilator+seed+%d" % seed, "+verilator+coverage+file+" + dat]
    if seed_plusarg:
        command.append("+seed=%d" % seed)
    command += plusargs
    start = time.time()
    # The log is written as the run goes, and wait4 gives the run's own processor time
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(c) for c in command) + "\n")
        handle.flush()
        proc = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT)
        timer = threading.Timer(timeout, proc.kill)
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timed_out = not timer.is_alive()
        timer.cancel()
        proc.returncode = code = os.waitstatus_to_exitcode(status)
        if timed_out:
            handle.write("\nwall-clock timeout after %d s\n" % timeout)
            code = -1
    with open(log, errors="replace") as handle:
        output = handle.read()
    if code != 0 or not PASS_LINE.search(output):
        problem = "run failed (exit %d)" % code
    elif not os.path.exists(dat):
        problem = "no coverage file written"
    else:
        problem = None
    return name, problem, dat, time.time() - start, usage.ru_utime + usage.ru_stime, log


# COVERAGE DATA
def read_points(path):
    """Line and branch points summed over instances, {(file, line, column, kind, arm): (lines, count)},
    and cover points summed over instances, {(file, name): count}."""
    points = {}
    covers = {}
    with open(path) as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rsplit("' ", 1)
            fields = dict(part.split("\x02", 1) for part in key.split("\x01")[1:])
            kind = fields.get("t")
            if kind == "covergroup":
                ident = (os.path.normpath(fields["f"]), fields["h"])
                covers[ident] = covers.get(ident, 0) + int(count)
                continue
            if kind == "user":
                ident = (os.path.normpath(fields["f"]), "property " + fields["o"])
                covers[ident] = covers.get(ident, 0) + int(count)
                continue
            if kind not in ("line", "branch"):
                sys.exit("coverage: unexpected point type in %s: %s" % (path, text.strip()))
            spans = set()
            for span in filter(None, fields.get("S", "").split(",")):
                low, _, high = span.partition("-")
                spans.update(range(int(low), int(high or low) + 1))
            ident = (os.path.normpath(fields["f"]), int(fields["l"]), fields.get("n"), kind, fields.get("o"))
            old = points.get(ident, (spans, 0))
            points[ident] = (old[0] | spans, old[1] + int(count))
    return points, covers


def measure(points):
    """Lines and branch arms by file: {file: ({line: hit}, {(line, column, kind, arm, spans): hit})}.

    Lines are the source lines that Verilator lists under its line and branch points, and a line
    counts as hit when a point that lists it was hit. Branch arms are the if, else and
    conditional arms that Verilator counts as branches, implicit else arms included, and the case
    items that it counts among its line points.
    """
    data = {}
    for (name, line, column, kind, arm), (spans, count) in points.items():
        lines, branches = data.setdefault(name, ({}, {}))
        if kind == "branch" or arm == "case":
            branches[(line, column, kind, arm, frozenset(spans | {line}))] = count > 0
        # A conditional operator spans its own line, which runs whichever arm is taken
        if arm.startswith("cond_"):
            continue
        if kind == "branch":
            spans = spans | {line}
        for number in spans:
            lines[number] = lines.get(number, False) or count > 0
    return data


def function_lines(source, name):
    """Lines of the named function, from its header to endfunction."""
    lines = set()
    inside = False
    for index, text in enumerate(source):
        if re.search(r"\bfunction\b.*\b%s\s*\(" % re.escape(name), text):
            inside = True
        if inside:
            lines.add(index + 1)
            if re.search(r"\bendfunction\b", text):
                inside = False
    return lines


def read_waivers(path):
    waivers = []
    for number, words in enumerate(read_list(path) if os.path.exists(path) else [], 1):
        if len(words) < 4:
            sys.exit("coverage: waiver %d of %s needs file, kind, match and a reason" % (number, path))
        name, kind, match, reason = words[0], words[1], words[2], " ".join(words[3:])
        if kind not in ("line", "branch", "both"):
            sys.exit("coverage: waiver %d of %s has kind %s, not line, branch or both" % (number, path, kind))
        with open(name) as handle:
            source = handle.read().split("\n")
        if match.startswith("function:"):
            lines = function_lines(source, match.split(":", 1)[1])
        else:
            lines = {index + 1 for index, text in enumerate(source) if match in text}
        if not lines:
            sys.exit("coverage: waiver %d of %s matches no line of %s" % (number, path, name))
        waivers.append({"file": name, "kind": kind, "lines": lines, "reason": reason, "used": 0, "hit": 0})
    return waivers


def apply_waivers(data, waivers):
    waived = {}
    for waiver in waivers:
        if waiver["file"] not in data:
            continue
        lines, branches = data[waiver["file"]]
        count = waived.setdefault(waiver["file"], [0, 0])
        for number in sorted(waiver["lines"]):
            if waiver["kind"] in ("line", "both") and number in lines:
                waiver["hit"] += lines.pop(number)
                count[0] += 1
                waiver["used"] += 1
            if waiver["kind"] in ("branch", "both"):
                for key in [key for key in branches if number in key[4]]:
                    waiver["hit"] += branches.pop(key)
                    count[1] += 1
                    waiver["used"] += 1
    return waived


def totals(data, keep):
    line_hit = line_all = branch_hit = branch_all = 0
    for name, (lines, branches) in data.items():
        if keep(name):
            line_all += len(lines)
            line_hit += sum(1 for count in lines.values() if count)
            branch_all += len(branches)
            branch_hit += sum(1 for count in branches.values() if count)
    return line_hit, line_all, branch_hit, branch_all


def percent(hit, count):
    return 100.0 * hit / count if count else 100.0


def is_rtl(name):
    return name.startswith("rtl/")


class Cores:
    """Counts the cores that builds and runs hold, so that together they never exceed the limit.

    Work waits while work of a higher rank waits, so that freed cores go to the top-level runs,
    which are the longest, before the unit builds. Each piece of work also holds one slot, a job
    of make's jobserver when there is one.
    """

    def __init__(self, total, slots):
        self.total = total
        self.free = total
        self.waiting = {}
        self.condition = threading.Condition()
        self.slots = slots

    def hold(self, count, rank, work, *args):
        count = min(count, self.total)
        with self.condition:
            self.waiting[rank] = self.waiting.get(rank, 0) + 1
            self.condition.wait_for(lambda: self.free >= count and
                                    not any(n for r, n in self.waiting.items() if r > rank))
            self.waiting[rank] -= 1
            self.free -= count
            self.condition.notify_all()
        try:
            with self.slots.slot():
                return work(*args)
        finally:
            with self.condition:
                self.free += count
                self.condition.notify_all()


def read_reasons(path, what):
    """Name and free text a line, the text kept as written (it may hold an apostrophe)."""
    reasons = {}
    with open(path) if path else open(os.devnull) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split(None, 1)
            if len(words) == 1:
                sys.exit("coverage: %s needs a name and a reason: %s" % (what, words[0]))
            if words:
                reasons[words[0]] = words[1].strip()
    return reasons


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--unit-list", required=True, help="name top filelist seed [plusargs]")
    parser.add_argument("--top-list", help="top-level list: name seed [plusargs]")
    parser.add_argument("--top", default="tb_top")
    parser.add_argument("--top-files", nargs="*", default=[])
    parser.add_argument("--top-param", action="append", default=[], help="NAME=VALUE of the top-level build")
    parser.add_argument("--top-skip", help="top-level tests left out of coverage: name reason")
    parser.add_argument("--cover-files", nargs="*", default=[], help="files whose cover points must all be hit")
    parser.add_argument("--known", nargs="*", default=[], help="lists of known failures: run name, reason")
    parser.add_argument("--cover-gaps", help="cover points that no test reaches yet: name, reason")
    parser.add_argument("--config", nargs="*", default=[], help="Verilator control files of every build")
    parser.add_argument("--rtl-list", required=True, help="file list of the full RTL")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--cores", type=int, default=os.cpu_count() or 2,
                        help="cores that builds and runs may hold at once")
    parser.add_argument("--run-jobs", type=int, default=0,
                        help="simulations at once, 0 for as many as --cores allows")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs of a unit build")
    parser.add_argument("--top-build-jobs", type=int, default=4, help="compile jobs of the top-level build")
    parser.add_argument("--shortest-first", action="store_true",
                        help="top-level runs with the lowest cycle limit first, for early partial results")
    parser.add_argument("--timeout", type=int, default=14400, help="wall-clock limit of one run in seconds")
    parser.add_argument("--optimize", default="-O1", help="C++ optimization of the RTL's models")
    parser.add_argument("--class-optimize", default="-O0",
                        help="C++ optimization of testbench classes and of code that runs once")
    args = parser.parse_args()

    for sub in ("obj", "logs", "dat"):
        os.makedirs(os.path.join(args.build, sub), exist_ok=True)

    # Tests by build
    tests = {}
    top_job = (args.top, tuple(args.top_files))
    if args.top_list:
        pcap_dir = os.path.join(args.build, "pcap")
        os.makedirs(pcap_dir, exist_ok=True)
        skip = read_reasons(args.top_skip, "top-level leave-out")
        names = set()
        for words in read_list(args.top_list):
            name, seed = words[:2]
            names.add(name)
            if name in skip:
                print("left out  top_%s_s%s: %s" % (name, seed, skip[name]))
                continue
            plusargs = ["+TEST=" + name]
            for word in words[2:]:
                # Keep packet captures of this run inside the coverage build
                if word.startswith("+PCAP="):
                    word = "+PCAP=" + os.path.join(pcap_dir, name)
                # Verilator starts every variable without an initial value at random, not one module
                elif word.startswith("@random_start="):
                    word = "+verilator+rand+reset+2"
                elif word.startswith("@"):
                    sys.exit("coverage: unknown marker %s of %s in %s" % (word, name, args.top_list))
                plusargs.append(word)
            tests.setdefault(top_job, []).append(("top_%s_s%s" % (name, seed), int(seed), plusargs))
        for name in sorted(set(skip) - names):
            sys.exit("coverage: %s names %s, which is not in %s" % (args.top_skip, name, args.top_list))
    for words in read_list(args.unit_list):
        name, top, filelist, seed = words[:4]
        tests.setdefault((top, (filelist,)), []).append((name, int(seed), words[4:]))
    known = {}
    for path in args.known:
        known.update(read_reasons(path, "known failure"))
    # A known failure runs on past its errors to $finish, which writes its coverage file
    for job in tests:
        tests[job] = [(name, seed, plusargs + (["+verilator+error+limit+1000000"] if name in known else []))
                      for name, seed, plusargs in tests[job]]

    failures = []
    notes = []
    dats = {}
    built = []
    start = time.time()
    slots = Slots(args.cores)
    cores = Cores(args.cores, slots)
    run_jobs = min(args.run_jobs or args.cores, args.cores)
    # Unit runs first, since they are short, then the longest top-level runs by their cycle limit,
    # so that none is left to run alone at the end. A run thread takes the first waiting run.
    waiting = []
    waiting_lock = threading.Lock()

    def cycle_limit(plusargs):
        return max([int(word.split("=", 1)[1]) for word in plusargs if word.startswith("+MAX_CYCLES=")] or [0])

    def next_run():
        with waiting_lock:
            test, binary = heapq.heappop(waiting)[2:]
        return cores.hold(1, 1, run, test, binary, args.build, args.timeout)

    # One thread per build and at most run_jobs run threads. The cores that builds and runs
    # hold bound the work at any time.
    with cf.ThreadPoolExecutor(max_workers=len(tests)) as builders, \
            cf.ThreadPoolExecutor(max_workers=run_jobs) as runners:
        runs = []
        pending = []
        for job in tests:
            top_level = job == top_job
            flags = list(args.config)
            if top_level:
                # Modules are inlined. With -fno-inline the compile spreads over more files, but
                # the model ran one_message at 1.5 times the processor time.
                flags += ["-G" + param for param in args.top_param] + ["--coverage-user"]
            jobs = args.top_build_jobs if top_level else args.build_jobs
            pending.append(builders.submit(cores.hold, jobs, 1 if top_level else 0, build, job, args.build, flags,
                                           jobs, args.optimize, args.class_optimize, slots.shared))
        # Top-level runs wait for the unit builds while unit runs are left to start, so that a
        # rebuilt top level does not take the run threads ahead of the short unit runs
        held = []
        unit_builds = len(pending) - (top_job in tests)
        building = set(pending)
        while building or held:
            done, building = cf.wait(building, timeout=2, return_when=cf.FIRST_COMPLETED)
            for future in done:
                job, ok, binary, seconds, log = future.result()
                print("build %-40s %7.1f s  %s" % (job[0] + " " + " ".join(job[1]), seconds,
                                                   "ok" if ok else "FAIL"), flush=True)
                unit_builds -= job != top_job
                if not ok:
                    failures.append("build of %s failed, log %s" % (job[0], log))
                else:
                    built.append(job)
                    held.append((job, binary))
            idle = not waiting and sum(not future.done() for future in runs) < run_jobs
            for job, binary in [row for row in held if row[0] != top_job or not unit_builds or idle]:
                held.remove((job, binary))
                seed_plusarg = reads_seed(files_of(job[1]))
                with waiting_lock:
                    for name, seed, plusargs in tests[job]:
                        # A run without a limit has the testbench's, the lowest of the list
                        limit = cycle_limit(plusargs)
                        order = limit if args.shortest_first else -limit
                        heapq.heappush(waiting, ((job == top_job, order, name), len(waiting),
                                                 (name, seed, plusargs, seed_plusarg), binary))
                runs += [runners.submit(next_run) for _ in tests[job]]
        for future in cf.as_completed(runs):
            name, problem, dat, seconds, processor, log = future.result()
            # A known failure does not fail coverage, and what it ran still counts
            counted = os.path.exists(dat) and (not problem or name in known)
            if problem and name in known:
                state = "KNOWN FAILURE (%s), %s: %s" % (
                    problem, "counted" if counted else "no coverage file", known[name])
                notes.append("%s: known failure, %s, %s" % (
                    name, problem, "its coverage counted" if counted else "no coverage file to count"))
            else:
                state = problem or "pass"
            print("run   %-40s %7.1f s %7.1f s cpu  %s" % (name, seconds, processor, state), flush=True)
            if problem and name not in known:
                failures.append("%s: %s, log %s" % (name, problem, log))
            if counted:
                dats[name] = dat
        for name in sorted(set(known) - {row[0] for rows in tests.values() for row in rows}):
            notes.append("%s is listed as a known failure but was not run" % name)
    print("builds and runs took %.0f s" % (time.time() - start), flush=True)

    # Per test
    merge_start = time.time()
    print("\n%-36s %16s %16s" % ("test (rtl/ only)", "lines", "branches"))
    for name in sorted(dats):
        single = measure(read_points(dats[name])[0])
        apply_waivers(single, read_waivers(args.waivers))
        line_hit, line_all, branch_hit, branch_all = totals(single, is_rtl)
        print("%-36s %6.1f%% %4d/%-4d %6.1f%% %4d/%-4d" % (
            name, percent(line_hit, line_all), line_hit, line_all,
            percent(branch_hit, branch_all), branch_hit, branch_all))

    # Merge
    merged = os.path.join(args.build, "merged.dat")
    if dats:
        subprocess.run(["verilator_coverage", "--write", merged] + [dats[n] for n in sorted(dats)],
                       check=True, stdout=subprocess.DEVNULL)
        points, covers = read_points(merged)
        data = measure(points)
    else:
        data, covers = {}, {}
    print("reading and merging the coverage data took %.0f s" % (time.time() - merge_start), flush=True)
    waivers = read_waivers(args.waivers)
    waived = apply_waivers(data, waivers)
    for waiver in waivers:
        if not waiver["used"] and waiver["file"] in data:
            failures.append("waiver on %s matches no coverage point" % waiver["file"])
        if waiver["hit"]:
            failures.append("waiver on %s covers %d points that were hit" % (waiver["file"], waiver["hit"]))

    # Per file
    compiled = set(files_of([filelist for job in built for filelist in job[1]]))
    rtl_files = [name for name in files_of([args.rtl_list]) if is_rtl(name)]
    print("\n%-36s %16s %16s %8s" % ("file", "lines", "branches", "waived"))
    for name in sorted(set(rtl_files) | {n for n in data if is_rtl(n)}):
        if name not in data:
            if name in compiled:
                print("%-36s %16s %16s" % (name, "no points", "no points"))
            else:
                print("%-36s %16s" % (name, "NOT MEASURED"))
                failures.append("%s was not simulated by any test" % name)
            continue
        line_hit, line_all, branch_hit, branch_all = totals(data, lambda n: n == name)
        flag = "" if min(percent(line_hit, line_all), percent(branch_hit, branch_all)) >= args.minimum else "  <"
        if flag:
            failures.append("%s below %.0f%% of lines or branches" % (name, args.minimum))
        print("%-36s %6.1f%% %4d/%-4d %6.1f%% %4d/%-4d %3d %3d%s" % (
            name, percent(line_hit, line_all), line_hit, line_all,
            percent(branch_hit, branch_all), branch_hit, branch_all,
            *waived.get(name, [0, 0]), flag))
    line_hit, line_all, branch_hit, branch_all = totals(data, is_rtl)
    print("%-36s %6.1f%% %4d/%-4d %6.1f%% %4d/%-4d" % (
        "total", percent(line_hit, line_all), line_hit, line_all,
        percent(branch_hit, branch_all), branch_hit, branch_all))
    missed = os.path.join(args.build, "uncovered.txt")
    with open(missed, "w") as handle:
        for name in sorted(n for n in data if is_rtl(n)):
            lines, branches = data[name]
            for number in sorted(n for n, hit in lines.items() if not hit):
                handle.write("%s:%d line\n" % (name, number))
            for line, _, _, arm, _ in sorted(k for k, hit in branches.items() if not hit):
                handle.write("%s:%d branch %s\n" % (name, line, arm))
    print("uncovered lines and arms: %s" % missed)

    # Cover points
    gaps = read_reasons(args.cover_gaps, "cover point gap")
    seen = set()
    for cover_file in args.cover_files:
        bins = sorted((name, count) for (where, name), count in covers.items() if where == cover_file)
        print("\n%-60s %10s" % ("cover point of " + cover_file, "hits"))
        for name, count in bins:
            seen.add(name)
            print("%-60s %10d%s" % (name, count, "" if count else "  < KNOWN GAP" if name in gaps else "  <"))
            if not count and name in gaps:
                notes.append("cover point %s not hit, a known gap: %s" % (name, gaps[name]))
            elif not count:
                failures.append("cover point %s not hit" % name)
            elif name in gaps:
                failures.append("cover point %s is hit, so %s should no longer list it" % (name, args.cover_gaps))
        if not bins:
            failures.append("no cover point of %s in the coverage data" % cover_file)
    for name in sorted(set(gaps) - seen):
        failures.append("%s lists %s, which is no cover point" % (args.cover_gaps, name))

    if not line_all or percent(line_hit, line_all) < args.minimum:
        failures.append("line coverage below %.0f%%" % args.minimum)
    if not branch_all or percent(branch_hit, branch_all) < args.minimum:
        failures.append("branch coverage below %.0f%%" % args.minimum)
    for note in notes:
        print("NOTE: " + note)
    for failure in failures:
        print("FAIL: " + failure)
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
