#!/usr/bin/env python3
"""Check the logs, run records and case reports of gatesyn lint against a list of waived warnings."""
import argparse
import collections
import json
import re
import sys

BANNER = re.compile(r"^generated-by: gatesyn \S+")
MESSAGE = re.compile(r"^(?P<level>Warning|Note|ERROR): \[(?P<code>[A-Z]+-\d+)\] "
                     r"(?:(?P<place>[^\s:]+:\d+): )?(?P<text>.*)$")


def read_waivers(path, problems):
    """Waivers: code, file:line, then the reason in plain words."""
    waivers = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split(None, 2)
            if len(words) < 3:
                problems.append("%s:%d: a waiver needs a code, a place and a reason" % (path, number))
                continue
            key = (words[0], words[1])
            if key in waivers:
                problems.append("%s:%d: %s %s is listed twice" % (path, number, *key))
            waivers[key] = words[2]
    return waivers


def read_log(run, problems):
    """Warnings of one log as (code, place, text); notes are passed over."""
    warnings = []
    try:
        lines = open(run + ".log").read().splitlines()
    except OSError as err:
        problems.append("%s.log: %s" % (run, err.strerror))
        return None
    if sum(1 for line in lines if BANNER.match(line)) != 1:
        problems.append("%s.log: not one banner of the front end" % run)
    for number, line in enumerate(lines, 1):
        match = MESSAGE.match(line)
        if BANNER.match(line):
            continue
        if not match:
            problems.append("%s.log:%d: line not understood: %s" % (run, number, line))
        elif match["level"] == "ERROR":
            problems.append("%s.log:%d: %s" % (run, number, line))
        elif match["level"] == "Warning":
            warnings.append((match["code"], match["place"] or "-", match["text"]))
    return warnings


def check_record(run, warnings, problems):
    path = run + ".run.json"
    try:
        record = json.load(open(path))
        end, code, counts = record["end"], record["exit_code"], record["counts"]
        total, by_code = counts["warnings"], counts["warnings_by_code"]
    except (OSError, ValueError, KeyError, TypeError) as err:
        problems.append("%s: no readable run record (%s)" % (path, err))
        return
    if end != "pass" or code != 0:
        problems.append("%s: the run ended %s with exit code %s" % (path, end, code))
    # gatesyn prints at most 20 warnings of one code, so the log alone may not show them all
    seen = collections.Counter(code for code, _, _ in warnings)
    if total != len(warnings) or dict(seen) != by_code:
        problems.append("%s: the record counts %d warnings %s, the log shows %d %s"
                        % (path, total, by_code, len(warnings), dict(seen)))


def check_cases(run, problems):
    """Every item of the case report is a case or select not shown complete or in range."""
    path = run + ".cases"
    try:
        items = [line for line in open(path).read().splitlines() if line.strip()]
    except OSError as err:
        problems.append("%s: %s" % (path, err.strerror))
        return
    for item in items:
        problems.append("%s: case item: %s" % (path, item))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--waivers", required=True)
    parser.add_argument("runs", nargs="+", help="RUN for RUN.log and RUN.run.json")
    args = parser.parse_args()

    problems = []
    waivers = read_waivers(args.waivers, problems)
    used = set()
    for run in args.runs:
        warnings = read_log(run, problems)
        if warnings is None:
            continue
        check_record(run, warnings, problems)
        check_cases(run, problems)
        for code, place, text in warnings:
            key = (code, place)
            if key in waivers:
                used.add(key)
                print("%s: waived %s %s: %s" % (run, code, place, waivers[key]))
            else:
                problems.append("%s: warning not waived: %s %s: %s" % (run, code, place, text))
    for key in waivers:
        if key not in used:
            problems.append("%s: waiver %s %s matches no warning" % (args.waivers, *key))

    for problem in problems:
        print("elab check: " + problem)
    print("elab check: %d runs, %d waivers, %d problems" % (len(args.runs), len(waivers), len(problems)))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
