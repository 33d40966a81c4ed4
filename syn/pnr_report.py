#!/usr/bin/env python3
"""Check and summarise one syn/pnr.sh layout run."""

import argparse
import re
import sys
from pathlib import Path

PERIOD = 2780.0


def read_check(path):
    if not path.is_file():
        raise ValueError(f"{path} is missing")
    check = {"corners": {}, "clocks": {}, "paths": {}}
    ended = False
    for line in path.read_text().splitlines():
        words = line.split()
        if ended:
            raise ValueError(f"check.txt: text after the end line '{line}'")
        if words == ["end"]:
            ended = True
        elif len(words) == 3 and words[0] == "clock":
            check["clocks"][words[1]] = float(words[2])
        elif len(words) == 6 and words[0] == "corner":
            check["corners"][words[1]] = [float(value) for value in words[2:]]
        elif len(words) == 6 and words[0] == "path" and words[2] in ("setup", "hold"):
            check["paths"][(words[1], words[2])] = (float(words[3]), words[4], words[5])
        elif len(words) == 2 and words[0] in ("nets", "unrouted", "cells", "macros", "gates"):
            check[words[0]] = int(words[1])
        elif len(words) == 2 and words[0] == "area":
            check["area"] = float(words[1])
        elif len(words) == 3 and words[0] in ("die", "core"):
            check[words[0]] = (float(words[1]), float(words[2]))
        else:
            raise ValueError(f"check.txt: cannot parse '{line}'")
    if not ended:
        raise ValueError("check.txt ends early (no end line)")
    for key in ("nets", "unrouted", "cells", "macros", "gates", "area", "die", "core"):
        if key not in check:
            raise ValueError(f"check.txt has no {key} line")
    if min(check["core"]) <= 0:
        raise ValueError("check.txt gives an empty core")
    if not check["clocks"]:
        raise ValueError("check.txt has no clock line")
    for corner in ("WC", "BC"):
        if corner not in check["corners"]:
            raise ValueError(f"check.txt has no line for corner {corner}")
        for kind in ("setup", "hold"):
            if (corner, kind) not in check["paths"]:
                raise ValueError(f"check.txt has no {kind} path for corner {corner}")
    return check


STEP_LINE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. "
                       r"CPU time: .* Peak memory: (\d+)KB\.")


def read_steps(path):
    """Wall time in seconds and peak memory in MB of every flow step."""
    if not path.is_dir():
        raise ValueError(f"{path} is missing")
    unfinished = sorted(log.name for log in path.glob("*.tmp.log"))
    if unfinished:
        raise ValueError(f"unfinished flow steps in {path}: {', '.join(unfinished)}")
    steps = {}
    for log in sorted(path.glob("[0-9]*.log")):
        matches = [STEP_LINE.search(line) for line in log.read_text(errors="replace").splitlines()
                   if line.startswith("Elapsed time:")]
        if not matches and log.stem.startswith("1_"):
            continue
        if len(matches) != 1 or matches[0] is None:
            raise ValueError(f"{log} has no single parsable elapsed time line")
        hours, minutes, seconds, peak = matches[0].groups()
        steps[log.stem] = (int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds), int(peak) / 1024)
    for step in ("5_2_route", "6_report"):
        if step not in steps:
            raise ValueError(f"no log of the flow step {step} in {path}")
    return steps


def read_time(path):
    """Wall time in seconds and peak resident memory in MB of the flow runs in /usr/bin/time -v."""
    if not path.is_file():
        raise ValueError(f"{path} is missing")
    walls = []
    peaks = []
    for line in path.read_text().splitlines():
        key, _, value = line.strip().rpartition(": ")
        if key.startswith("Elapsed (wall clock) time"):
            parts = [float(part) for part in value.split(":")]
            walls.append(sum(part * 60 ** power for power, part in enumerate(reversed(parts))))
        elif key == "Maximum resident set size (kbytes)":
            peaks.append(int(value) / 1024)
    if not walls or len(walls) != len(peaks):
        raise ValueError(f"{path} gives no wall time or no maximum resident set size of a run")
    return sum(walls), max(peaks)


def count_drc(path):
    if not path.is_file():
        raise ValueError(f"{path} is missing")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def same_netlist(netlist, results):
    """The flow must take the netlist as it is, without synthesizing it again."""
    flow_netlist = results / "1_2_yosys.v"
    for path in (netlist, flow_netlist):
        if not path.is_file():
            raise ValueError(f"{path} is missing")
    return netlist.read_bytes() == flow_netlist.read_bytes()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--block", required=True)
    parser.add_argument("--size", required=True)
    parser.add_argument("--netlist", required=True, type=Path)
    args = parser.parse_args()

    base = Path("asap7") / args.block / "base"
    try:
        check = read_check(args.work / "check.txt")
        drc = count_drc(args.work / "reports" / base / "5_route_drc.rpt")
        steps = read_steps(args.work / "logs" / base)
        wall, peak = read_time(args.work / "time.txt")
        taken = same_netlist(args.netlist, args.work / "results" / base)
    except (OSError, ValueError) as error:
        print(f"pnr: error: {error}", file=sys.stderr)
        return 1

    failures = []
    if not taken:
        failures.append("the flow changed the netlist of make synth (1_2_yosys.v differs)")
    clocks = ", ".join(f"{name} {period:.0f} ps" for name, period in check["clocks"].items())
    if check["clocks"] != {"clk": PERIOD}:
        failures.append(f"clocks are {clocks}, not clk at {PERIOD:.0f} ps")
    utilization = 100 * check["area"] / (check["core"][0] * check["core"][1])
    routed = check["nets"] - check["unrouted"]
    lines = [f"layout of {args.block}, size {args.size}, netlist of make synth, clock {clocks}",
             f"cells {check['cells']} (clock gates {check['gates']}, macros {check['macros']}), "
             f"cell area {check['area']:.1f} um2, die {check['die'][0]:.1f} x {check['die'][1]:.1f} um, "
             f"utilization {utilization:.1f}% of the core",
             f"nets routed {routed} of {check['nets']}, router DRC violations {drc}",
             f"run time {wall:.0f} s (detailed routing {steps['5_2_route'][0]:.0f} s), "
             f"peak memory {peak / 1024:.1f} GB",
             "",
             "corner  setup_wns_ps  setup_tns_ps  hold_wns_ps  hold_tns_ps"]
    for corner, (setup_ws, setup_tns, hold_ws, hold_tns) in sorted(check["corners"].items(), reverse=True):
        lines.append(f"{corner:<6}  {setup_ws:>12.1f}  {setup_tns:>12.1f}  {hold_ws:>11.1f}  {hold_tns:>11.1f}")
        if setup_ws < 0:
            failures.append(f"setup slack {setup_ws:.1f} ps at {corner}")
        if hold_ws < 0:
            failures.append(f"hold slack {hold_ws:.1f} ps at {corner}")
    lines += ["", "corner  check  slack_ps  start  end"]
    for (corner, kind), (slack, start, end) in sorted(check["paths"].items(), reverse=True):
        lines.append(f"{corner:<6}  {kind:<5}  {slack:>8.1f}  {start}  {end}")
    if check["unrouted"]:
        failures.append(f"{check['unrouted']} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")

    corners = check["corners"]
    lines += ["", "| Unit | Size | Cells | Area (um2) | Utilization | Nets routed | DRC | "
              "Setup WC / BC (ps) | Hold WC / BC (ps) | Run time | Peak memory |",
              f"| {args.block} | {args.size} | {check['cells']:,} | {check['area']:,.0f} | {utilization:.1f}% | "
              f"{routed:,} of {check['nets']:,} | {drc} | {corners['WC'][0]:+.1f} / {corners['BC'][0]:+.1f} | "
              f"{corners['WC'][2]:+.1f} / {corners['BC'][2]:+.1f} | {wall / 60:.0f} min | {peak / 1024:.1f} GB |"]
    lines += ["", "result: " + ("fail, " + "; ".join(failures) if failures else "pass")]

    (args.work / "results.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
