#!/usr/bin/env python3
"""Run simulation test lists in parallel and report one line a test."""
import argparse
import concurrent.futures as cf
import os
import re
import shlex
import subprocess
import sys
import time

from jobslots import Slots


def read_list(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append((number, shlex.split(line)))
    return rows


def read_known(path):
    """Known failures: a run name, then a reason in plain words (not split as shell words)."""
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def sim_options(words, seed):
    """Plusargs, and simulator options for the markers of a test list."""
    plusargs, options = [], []
    for word in words:
        if word.startswith("@random_start="):
            template = os.environ.get("SIM_RANDOM_START_OPT")
            if not template:
                raise ValueError("SIM_RANDOM_START_OPT is not set, so %s cannot run" % word)
            module = word.split("=", 1)[1]
            options += shlex.split(template.replace("{seed}", str(seed)).replace("{module}", module))
        elif word.startswith("@"):
            raise ValueError("unknown marker %s" % word)
        else:
            plusargs.append(word)
    return plusargs, options


def cycle_limit(words):
    return max([int(word.split("=", 1)[1]) for word in words if word.startswith("+MAX_CYCLES=")] or [0])


def run(job, sim, build, timeout, slots):
    name, top, files, seed, words = job
    log = os.path.join(build, "logs", name + ".log")
    try:
        plusargs, options = sim_options(words, seed)
    except ValueError as err:
        with open(log, "w") as handle:
            handle.write("%s\n" % err)
        return name, False, 0.0, log
    command = shlex.split(sim) + options
    for item in files:
        command += [os.environ.get("SIM_FILES_OPT", "-f"), item]
    command += [os.environ.get("SIM_TOP_OPT", "--top"), top,
                os.environ.get("SIM_SEED_OPT", "--seed"), str(seed)] + plusargs
    with slots.slot():
        start = time.time()
        try:
            proc = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                  text=True, timeout=timeout)
            output, code = proc.stdout, proc.returncode
        except subprocess.TimeoutExpired as err:
            output = (err.stdout or b"").decode(errors="replace") if isinstance(err.stdout, bytes) else (err.stdout or "")
            output += "\nwall-clock timeout after %d s\n" % timeout
            code = -1
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(c) for c in command) + "\n" + output)
    passed = code == 0 and re.search(r"^\s*PASS\b", output, re.M) is not None
    return name, passed, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--top-list", help="top-level list: name seed [plusargs]")
    parser.add_argument("--top", default="tb_top")
    parser.add_argument("--top-files", nargs="*", default=[])
    parser.add_argument("--unit-list", help="unit list: name top filelist seed [plusargs]")
    parser.add_argument("--known", help="known failures: name reason")
    parser.add_argument("--only", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="simulations at once, each also a job of make's jobserver when there is one")
    parser.add_argument("--timeout", type=int, default=3000)
    args = parser.parse_args()

    sim = os.environ.get("SIM_RUN")
    if not sim:
        sys.exit("SIM_RUN is not set")
    os.makedirs(os.path.join(args.build, "logs"), exist_ok=True)

    jobs = []
    if args.unit_list:
        for _, words in read_list(args.unit_list):
            name, top, filelist, seed = words[:4]
            jobs.append((name, top, [filelist], int(seed), words[4:]))
    if args.top_list:
        for _, words in read_list(args.top_list):
            name, seed = words[:2]
            run_name = "top_%s_s%s" % (name, seed)
            jobs.append((run_name, args.top, args.top_files, int(seed), ["+TEST=" + name] + words[2:]))
    if args.only:
        jobs = [job for job in jobs if re.search(args.only, job[0])]
    if not jobs:
        sys.exit("no tests selected")
    # Highest cycle limit first, so that no long run is left alone at the end
    jobs.sort(key=lambda job: -cycle_limit(job[4]))

    known = read_known(args.known)
    failures = []
    slots = Slots(args.jobs)
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, job, sim, args.build, args.timeout, slots) for job in jobs]
        for future in cf.as_completed(futures):
            name, passed, seconds, log = future.result()
            if passed:
                state = "pass" if name not in known else "pass (listed as known failure)"
            elif name in known:
                state = "KNOWN FAILURE: " + known[name]
            else:
                state = "FAIL"
                failures.append(name)
            print("%-48s %6.1f s  %s" % (name, seconds, state), flush=True)
            if state == "FAIL":
                print("    log: " + log)
    print("%d tests, %d unexpected failures" % (len(jobs), len(failures)))
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
