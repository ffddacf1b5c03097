#!/usr/bin/env python3
"""Layout results of the OpenROAD flow: routing, router DRC, slack at every corner and output hold."""
import argparse
import json
import os
import re
import sys

DRC_METRIC = "detailedroute__route__drc_errors"
CHECKS = ("setup", "hold", "recovery", "removal")
COUNTS = ("signal_nets", "unrouted_nets", "routed", "outputs_without_min_delay")
TIMES = ("port_clock_latency", "output_hold_skew", "tree_BC_latest")


def read_checks(path):
    """Lines of the layout check hook, each parsed or reported."""
    checks = {"slack": {}}
    problems = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if words[0] in COUNTS and len(words) == 2 and re.fullmatch(r"\d+", words[1]):
                checks[words[0]] = int(words[1])
            elif words[0] in TIMES and len(words) == 2:
                try:
                    checks[words[0]] = float(words[1])
                except ValueError:
                    problems.append("%s:%d: no time (%s)" % (path, number, line.strip()))
            elif words[0] == "slack" and len(words) == 4 and words[2] in CHECKS:
                try:
                    checks["slack"][(words[1], words[2])] = float(words[3])
                except ValueError:
                    problems.append("%s:%d: no slack (%s)" % (path, number, line.strip()))
            else:
                problems.append("%s:%d: unparsed line: %s" % (path, number, line.strip()))
    return checks, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reports", required=True, help="the flow's reports folder of the design")
    parser.add_argument("--logs", required=True, help="the flow's logs folder of the design")
    parser.add_argument("--corners", nargs="+", required=True)
    args = parser.parse_args()

    problems = []
    rows = []

    # ROUTING AND SLACK
    checks_path = os.path.join(args.reports, "6_layout_checks.rpt")
    if not os.path.isfile(checks_path):
        sys.exit("FAIL: missing %s" % checks_path)
    checks, parse_problems = read_checks(checks_path)
    problems += parse_problems

    for key in COUNTS + TIMES:
        if key not in checks:
            problems.append("%s: no %s line" % (checks_path, key))
    if "signal_nets" in checks:
        rows.append(("signal nets", checks["signal_nets"], ""))
    if "unrouted_nets" in checks:
        bad = checks["unrouted_nets"] != 0
        rows.append(("unrouted nets", checks["unrouted_nets"], "FAIL" if bad else "ok"))
        if bad:
            problems.append("%d nets are not routed" % checks["unrouted_nets"])
    if checks.get("routed") == 0:
        problems.append("the router reports the design as not routed")

    for corner in args.corners:
        for check in CHECKS:
            slack = checks["slack"].get((corner, check))
            if slack is None:
                problems.append("no %s slack at corner %s" % (check, corner))
                continue
            rows.append(("%s slack %s (ps)" % (check, corner), "%.1f" % slack,
                         "FAIL" if slack < 0 else "ok"))
            if slack < 0:
                problems.append("%s slack %.1f ps at corner %s" % (check, slack, corner))

    # OUTPUT HOLD
    # Hold at the outputs counts from the port clock latency plus the skew of the negative minimum
    # output delay, which must reach the latest register of the routed BC tree.
    if checks.get("outputs_without_min_delay"):
        problems.append("%d outputs have no minimum output delay" % checks["outputs_without_min_delay"])
    if all(key in checks for key in TIMES):
        held_to = checks["port_clock_latency"] + checks["output_hold_skew"]
        bad = held_to < checks["tree_BC_latest"]
        rows.append(("outputs held to (ps)", "%.1f" % held_to, ""))
        rows.append(("latest BC register (ps)", "%.1f" % checks["tree_BC_latest"],
                     "FAIL" if bad else "ok"))
        if bad:
            problems.append("outputs are held to %.1f ps, before the latest BC register clock at %.1f ps"
                            % (held_to, checks["tree_BC_latest"]))

    # ROUTER DRC
    metrics_path = os.path.join(args.logs, "5_2_route.json")
    if not os.path.isfile(metrics_path):
        problems.append("missing %s" % metrics_path)
    else:
        with open(metrics_path) as handle:
            metrics = json.load(handle)
        drc = metrics.get(DRC_METRIC)
        if not isinstance(drc, int):
            problems.append("%s: no integer %s" % (metrics_path, DRC_METRIC))
        else:
            rows.append(("router DRC violations", drc, "FAIL" if drc else "ok"))
            if drc:
                problems.append("%d DRC violations after detailed routing" % drc)

    for name, value, state in rows:
        print("%-28s %12s  %s" % (name, value, state))
    for problem in problems:
        print("FAIL: " + problem)
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
