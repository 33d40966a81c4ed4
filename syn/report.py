#!/usr/bin/env python3
"""Collect the synthesis and timing results of one syn/synth.sh run."""

import argparse
import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text().splitlines()


def module_key(name):
    return name[1:] if name.startswith("\\") else name


def cell_counts(module):
    counts = module.get("num_cells_by_type")
    if counts is None:
        raise ReportError("stat.json has no cell types")
    flops = sum(n for cell, n in counts.items() if cell.startswith(("DFF", "ASYNC_DFF", "SDF")))
    gates = sum(n for cell, n in counts.items() if cell.startswith("ICG"))
    macros = sum(n for cell, n in counts.items() if cell.startswith(("fakeram", "fakeregfile")))
    return flops, gates, macros


def read_stat(out):
    path = out / "stat.json"
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    modules = json.loads(path.read_text()).get("modules")
    if not modules:
        raise ReportError("stat.json has no modules")
    stats = {}
    for name, module in modules.items():
        for field in ("num_cells", "area"):
            if field not in module:
                raise ReportError(f"stat.json: module {name} has no {field}")
        stats[module_key(name)] = module
    # yosys adds the area of known submodules to a module's area
    for module in stats.values():
        children = sum(stats[cell]["area"] * count
                       for cell, count in module.get("num_cells_by_type", {}).items() if cell in stats)
        module["local_area"] = module["area"] - children
    return stats


MODULE = re.compile(r"^module (\S+?)\s*\((.*?)^endmodule", re.S | re.M)
INSTANCE = re.compile(r"^  (\S+) (\S+) ?\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\(([^()]*)\)")


def read_gated(out):
    """Flip-flops per module whose clock pin is driven by a clock gate."""
    path = out / "netlist.v"
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    gated = {}
    for module, body in MODULE.findall(path.read_text()):
        gate_outputs = set()
        flop_clocks = []
        for cell, _, pins in INSTANCE.findall(body):
            connections = dict(PIN.findall(pins))
            if cell.startswith("ICG"):
                gate_outputs.add(connections.get("GCLK", "").strip())
            elif cell.startswith(("DFF", "ASYNC_DFF", "SDF")):
                flop_clocks.append(connections.get("CLK", "").strip())
        gated[module_key(module)] = sum(clock in gate_outputs for clock in flop_clocks)
    return gated


def read_units(out):
    units = []
    for line in read_lines(out / "units.txt"):
        words = line.split()
        if not words:
            continue
        if len(words) != 3 or words[0] != "unit":
            raise ReportError(f"units.txt: cannot parse '{line}'")
        units.append((words[1], words[2]))
    return units


def read_memories(out):
    memories = []
    for line in read_lines(out / "memories.txt"):
        words = line.split()
        if not words:
            continue
        if len(words) != 6 or words[0] != "memory" or words[5] not in ("flops", "macro", "over_limit"):
            raise ReportError(f"memories.txt: cannot parse '{line}'")
        memories.append(words[1:])
    return memories


def read_check(out):
    lines = read_lines(out / "check.txt")
    for line in lines:
        match = re.match(r"Found and reported (\d+) problems", line.strip())
        if match:
            return int(match.group(1))
    raise ReportError("check.txt has no problem count")


PATH_LINE = re.compile(r"(-?\d+\.\d|INF|-INF) (\d+) (\S+) (\S+)$")


def parse_path(text, where):
    match = PATH_LINE.match(text)
    if not match:
        raise ReportError(f"timing.txt: cannot parse {where} '{text}'")
    slack, depth, start, end = match.groups()
    return {"slack": float(slack), "depth": int(depth), "start": start, "end": end}


def read_timing(out):
    timing = {"units": {}, "paths": []}
    ended = False
    for line in read_lines(out / "timing.txt"):
        if ended:
            raise ReportError(f"timing.txt: text after the end line '{line}'")
        key, _, rest = line.partition(" ")
        if key == "end" and not rest:
            ended = True
        elif key == "check_setup" and rest.isdigit():
            timing["check_setup"] = int(rest)
        elif key == "gate_checks" and rest.isdigit():
            timing["gate_checks"] = int(rest)
        elif key == "reset_only_endpoints" and rest.isdigit():
            timing["reset_only_endpoints"] = int(rest)
        elif key in ("worst_setup", "worst_hold", "gate_setup"):
            timing[key] = None if rest == "none" else parse_path(rest, key)
        elif key == "tns":
            try:
                timing["tns"] = float(rest)
            except ValueError as error:
                raise ReportError(f"timing.txt: cannot parse '{line}'") from error
        elif key == "unit":
            name, _, rest = rest.partition(" ")
            timing["units"][name] = None if rest == "none" else parse_path(rest, f"unit {name}")
        elif key == "path":
            rank, _, rest = rest.partition(" ")
            timing["paths"].append(parse_path(rest, f"path {rank}"))
        else:
            raise ReportError(f"timing.txt: cannot parse '{line}'")
    if not ended:
        raise ReportError("timing.txt ends early (no end line)")
    for key in ("check_setup", "reset_only_endpoints", "worst_setup", "worst_hold", "tns", "gate_checks"):
        if key not in timing:
            raise ReportError(f"timing.txt has no {key} line")
    if not timing["paths"]:
        raise ReportError("timing.txt lists no paths")
    return timing


def slack_text(path):
    return "-" if path is None else f"{path['slack']:.1f}"


def format_table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    lines = []
    for row in [header] + rows:
        cells = []
        for i, value in enumerate(row):
            text = str(value)
            numeric = i > 0 and re.fullmatch(r"-?[\d.]+|-", text)
            cells.append(text.rjust(widths[i]) if numeric else text.ljust(widths[i]))
        lines.append("  ".join(cells).rstrip())
    lines.insert(1, "  ".join("-" * w for w in widths))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--period", required=True, type=int)
    parser.add_argument("--synth-time", required=True, type=int)
    parser.add_argument("--sta-time", required=True, type=int)
    parser.add_argument("--cpu-time", required=True, type=int)
    args = parser.parse_args()
    out = args.out

    try:
        stats = read_stat(out)
        units = read_units(out)
        memories = read_memories(out)
        problems = read_check(out)
        timing = read_timing(out)
        gated = read_gated(out)
        if args.top not in stats:
            raise ReportError(f"stat.json has no module {args.top}")

        rows = []
        total_cells = total_area = total_flops = total_macros = total_gated = 0
        if units:
            # the top keeps only glue cells and the unit instances
            units.append(("(top)", args.top))
        else:
            units = [(args.top, args.top)]
        for instance, module in units:
            if module not in stats:
                raise ReportError(f"stat.json has no module {module}")
            stat = stats[module]
            flops, gates, macros = cell_counts(stat)
            cells = stat["num_cells"]
            if instance == "(top)":
                path = None
            elif instance in timing["units"]:
                path = timing["units"][instance]
            else:
                raise ReportError(f"timing.txt has no line for unit {instance}")
            rows.append([instance, module.split("$")[0], cells, f"{stat['local_area']:.1f}", flops, gates,
                         gated.get(module, 0), macros, slack_text(path), "-" if path is None else path["depth"],
                         "-" if path is None else path["end"]])
            total_cells += cells
            total_area += stat["local_area"]
            total_flops += flops
            total_macros += macros
            total_gated += gated.get(module, 0)
        ports = timing["units"].get("ports")
        rows.append(["ports", "-", "-", "-", "-", "-", "-", "-", slack_text(ports),
                     "-" if ports is None else ports["depth"], "-" if ports is None else ports["end"]])
        rows.append(["total", "-", total_cells, f"{total_area:.1f}", total_flops,
                     sum(row[5] for row in rows if row[0] != "ports"), total_gated, total_macros,
                     slack_text(timing["worst_setup"]), "-", "-"])
    except (ReportError, OSError, ValueError, json.JSONDecodeError) as error:
        print(f"synth: error: {error}", file=sys.stderr)
        return 1

    failures = []
    setup = timing["worst_setup"]
    if setup is None:
        failures.append("no timed path")
    elif setup["slack"] < 0:
        failures.append(f"setup slack {setup['slack']:.1f} ps")
    if problems:
        failures.append(f"yosys check found {problems} problems (check.txt)")
    total_gates = sum(cell_counts(stats[module])[1] for _, module in units)
    if timing["gate_checks"] != total_gates:
        failures.append(f"{timing['gate_checks']} clock-gate enables timed, {total_gates} gates")
    gate_setup = timing.get("gate_setup")
    if total_gates and gate_setup is None:
        failures.append("no clock-gate enable path timed")
    if timing["check_setup"]:
        failures.append(f"sta check_setup reported {timing['check_setup']} lines (timing_checks.txt)")
    over = [m for m in memories if m[4] == "over_limit"]
    if over:
        failures.append(f"{len(over)} arrays above 4096 bits left in flip-flops")

    lines = [f"synthesis of {args.top}, clock {args.period} ps, asap7 RVT slow corner (SS)",
             f"run time: yosys {args.synth_time} s, sta {args.sta_time} s, processor time {args.cpu_time} s", ""]
    lines += format_table(["unit", "module", "cells", "area_um2", "flops", "clock_gates", "gated_flops", "macros",
                           "wns_ps", "depth", "worst end point"], rows)
    lines += ["",
              f"setup: worst slack {slack_text(setup)} ps, total negative slack {timing['tns']:.1f} ps",
              f"clock-gate enables: {timing['gate_checks']} timed, worst setup slack "
              f"{slack_text(timing.get('gate_setup'))} ps"
              + ("" if timing.get("gate_setup") is None else f" at {timing['gate_setup']['end']}"),
              f"flip-flops behind a clock gate: {total_gated} of {total_flops}",
              f"hold, ideal clock before hold repair: worst slack {slack_text(timing['worst_hold'])} ps",
              f"yosys check problems: {problems}, sta check_setup lines: {timing['check_setup']}, "
              f"end points fed by rst only: {timing['reset_only_endpoints']}", ""]
    small = [m for m in memories if m[4] == "flops"]
    large = [m for m in memories if m[4] != "flops"]
    lines.append(f"arrays of 4096 bits or less in flip-flops: {len(small)}, "
                 f"{sum(int(m[2]) * int(m[3]) for m in small)} bits")
    if large:
        lines += format_table(["module", "array", "depth", "width", "mapped to"],
                              [[m[0].split("$")[0], m[1], m[2], m[3], m[4]] for m in large])
    else:
        lines.append("arrays above 4096 bits: none")
    lines += ["", "ten worst setup paths"]
    lines += format_table(["rank", "slack_ps", "depth", "start point", "end point"],
                          [[str(i + 1), f"{p['slack']:.1f}", p["depth"], p["start"], p["end"]]
                           for i, p in enumerate(timing["paths"])])
    lines += ["", "result: " + ("fail, " + "; ".join(failures) if failures else "pass")]

    (out / "results.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"(full results in {out / 'results.txt'}, paths in {out / 'timing_paths.txt'})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
