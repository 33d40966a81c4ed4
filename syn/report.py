#!/usr/bin/env python3
"""usage: report.py synth <folder> <top> | power <folder> | pnr <folder> <block>"""

import json
import re
import sys
from pathlib import Path

FLOPS = ("DFF", "ASYNC_DFF", "SDF")
MACROS = ("fakeram", "fakeregfile")
POWER_CASES = ("power_low", "power_full")
POWER_GROUPS = ("Clock", "Sequential", "Combinational", "Macro", "Total")
POWER_UNITS = ("u_lnk_rx", "u_twr_cal", "u_eg_find", "u_jet_find", "u_esum", "u_obj_sort", "u_out_fmt",
               "u_ro_buf", "u_mon", "u_ctl")
POWER_LIMIT = 0.40
WINDOW = re.compile(r"^power window: cycles (\d+) to (\d+), (\d+) crossings, "
                    r"outputs compared in (\d+) cycles, (\d+) mismatches$", re.M)


class Broken(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Broken(f"{path} is missing")
    return path.read_text(errors="replace")


def read_json(path):
    try:
        return json.loads(read(path))
    except json.JSONDecodeError as error:
        raise Broken(f"{path}: {error}") from error


def read_keyed(path, keys):
    """Lines 'key value', exactly one for each key."""
    values = {}
    for line in read(path).splitlines():
        match = None
        for key in keys:
            match = match or re.fullmatch(rf"({re.escape(key)}) (\S.*)", line)
        if match is None or match.group(1) in values:
            raise Broken(f"{path}: cannot parse '{line}'")
        values[match.group(1)] = match.group(2)
    missing = [key for key in keys if key not in values]
    if missing:
        raise Broken(f"{path} has no line {', '.join(missing)}")
    return values


def slack(text, where):
    match = re.fullmatch(r"(-?\d+\.\d) (\S+)", text)
    if match is None:
        raise Broken(f"cannot parse the slack of {where}: '{text}'")
    return float(match.group(1)), match.group(2)


def gated_flops(netlist):
    """Flip-flops per module whose clock pin is driven by a clock gate."""
    gated = {}
    for module, body in re.findall(r"^module (\S+?)\s*\((.*?)^endmodule", read(netlist), re.S | re.M):
        cells = re.findall(r"^  (\S+) \S+ ?\s*\((.*?)\);", body, re.S | re.M)
        gate_clocks = {net.strip() for cell, pins in cells if cell.startswith("ICG")
                       for net in re.findall(r"\.GCLK\(([^()]*)\)", pins)}
        gated[module.lstrip("\\")] = sum(net.strip() in gate_clocks for cell, pins in cells if cell.startswith(FLOPS)
                                         for net in re.findall(r"\.CLK\(([^()]*)\)", pins))
    return gated


def synth(out, top):
    stat = read_json(out / "stat.json")
    modules = {name.lstrip("\\"): module for name, module in stat.get("modules", {}).items()}
    if top not in modules:
        raise Broken(f"{out / 'stat.json'} has no module {top}")
    design = stat.get("design", modules[top])
    units = [name for name in modules if name != top] or [top]
    timing = read_keyed(out / "timing.txt", ["period", "check_setup", "setup", "hold", "ports", "reset_registers", "reset_outputs"]
                        + [f"unit {name.rsplit('.', 1)[-1]}" for name in units])
    gated = gated_flops(out / "netlist.v")

    rows = []
    for name in units + ["total"]:
        module = design if name == "total" else modules[name]
        types = module.get("num_cells_by_type", {})
        if not types or "num_cells" not in module or "area" not in module:
            raise Broken(f"{out / 'stat.json'}: no cell counts or area of {name}")
        instance = name.rsplit(".", 1)[-1]
        unit_gated = sum(gated.values()) if name == "total" else gated.get(name, 0)
        value, end = slack(timing["setup"] if name == "total" else timing[f"unit {instance}"], instance)
        rows.append(f"{instance:<12} {module['num_cells']:>8} {module['area']:>10.1f} "
                    f"{sum(n for cell, n in types.items() if cell.startswith(FLOPS)):>7} "
                    f"{sum(n for cell, n in types.items() if cell.startswith('ICG')):>6} {unit_gated:>7} "
                    f"{sum(n for cell, n in types.items() if cell.startswith(MACROS)):>6} {value:>8.1f}  {end}")

    setup, _ = slack(timing["setup"], "setup")
    hold, hold_end = slack(timing["hold"], "hold")
    ports, ports_end = slack(timing["ports"], "ports")
    if timing["reset_registers"] == "none":
        raise Broken(f"{out / 'timing.txt'}: no timed path from rst to a register")
    reset = [slack(timing[key], key) if timing[key] != "none" else None
             for key in ("reset_registers", "reset_outputs")]
    if not timing["check_setup"].isdigit():
        raise Broken(f"{out / 'timing.txt'}: cannot parse the check_setup count")
    if not re.fullmatch(r"\d+(\.\d+)?", timing["period"]):
        raise Broken(f"{out / 'timing.txt'}: cannot parse the clock period")
    problems = int(timing["check_setup"])
    lines = [f"synthesis of {top}, asap7 RVT slow corner, {float(timing['period']):.0f} ps, before placement", "",
             f"{'unit':<12} {'cells':>8} {'area_um2':>10} {'flops':>7} {'gates':>6} {'gated':>7} "
             f"{'macros':>6} {'slack_ps':>8}  worst end point", *rows, "",
             f"worst path to an output: {ports:.1f} ps at {ports_end}",
             f"worst hold slack, ideal clock before hold repair: {hold:.1f} ps at {hold_end}",
             f"worst setup slack from rst: {reset[0][0]:.1f} ps to a register ({reset[0][1]}), "
             + (f"{reset[1][0]:.1f} ps to an output ({reset[1][1]})" if reset[1] else "no path to an output"),
             f"check_setup problems: {problems}"]
    failures = []
    if setup < 0:
        failures.append(f"setup slack {setup:.1f} ps")
    if problems:
        failures.append(f"{problems} check_setup lines (timing_checks.txt)")
    return lines, failures


def power(out):
    lines = []
    failures = []
    totals = []
    for case in POWER_CASES:
        folder = out / case
        groups = read_json(folder / "power.json")
        units = read_json(folder / "units.json")
        annotation = dict(re.findall(r"^(vcd|unannotated) +(\d+)$", read(folder / "annotation.txt"), re.M))
        window = WINDOW.search(read(folder / "replay.log"))
        if len(annotation) != 2 or window is None:
            raise Broken(f"{folder}: annotation.txt or the power window line of replay.log cannot be parsed")
        try:
            units = {row["name"]: row for row in units}
            parts = {group: {part: float(groups[group][part]) * 1e3 for part in ("leakage", "total")}
                     for group in POWER_GROUPS}
            unit_parts = {unit: [float(units[unit][part]) * 1e3 for part in ("internal", "switching", "leakage", "total")]
                          for unit in POWER_UNITS}
        except (KeyError, TypeError, ValueError) as error:
            raise Broken(f"{folder}: power.json or units.json has no figure {error}") from error
        start, end, crossings, compared, mismatches = (int(value) for value in window.groups())

        lines.append(f"{case}: " + ", ".join(f"{group.lower()} {parts[group]['total']:.3f}" for group in POWER_GROUPS)
                     + f" mW, macro leakage {parts['Macro']['leakage']:.3f} mW")
        lines.append(f"{case}: {crossings} crossings, outputs compared in {compared} cycles, {mismatches} mismatches, "
                     f"{annotation['vcd']} pins annotated, {annotation['unannotated']} not")
        for unit, (internal, switching, leakage, total) in unit_parts.items():
            lines.append(f"{case} {unit}: dynamic {internal + switching:.3f}, leakage {leakage:.3f}, "
                         f"total {total:.3f} mW")
        if compared == 0 or compared != end - start or compared != 9 * crossings or mismatches:
            failures.append(f"{case}: {mismatches} mismatches in {compared} cycles of a {end - start}-cycle window")
        if int(annotation["vcd"]) == 0 or int(annotation["unannotated"]):
            failures.append(f"{case}: {annotation['unannotated']} pins without activity")
        totals.append(parts["Total"]["total"])

    if min(totals) <= 0:
        raise Broken("a test has no power")
    ratio = totals[0] / totals[1]
    lines.append(f"ratio {POWER_CASES[0]} / {POWER_CASES[1]}: {ratio:.1%} (limit {POWER_LIMIT:.0%})")
    if ratio > POWER_LIMIT:
        failures.append(f"ratio {ratio:.1%} above {POWER_LIMIT:.0%}")
    return lines, failures


def layout(work, block):
    check = read_keyed(work / "check.txt", ["period", "setup WC", "setup BC", "hold WC", "hold BC", "nets", "unrouted",
                                            "cells", "area", "core"])
    try:
        figures = {key: float(value) for key, value in check.items()}
    except ValueError as error:
        raise Broken(f"{work / 'check.txt'}: {error}") from error
    drc = sum(line.startswith("violation type")
              for line in read(work / "reports/asap7" / block / "base/5_route_drc.rpt").splitlines())
    usage = read(work / "time.txt")
    walls = [sum(float(part) * 60 ** power for power, part in enumerate(reversed(value.split(":"))))
             for value in re.findall(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", usage)]
    peaks = [int(value) for value in re.findall(r"Maximum resident set size \(kbytes\): (\d+)", usage)]
    if not walls or len(walls) != len(peaks):
        raise Broken(f"{work / 'time.txt'} gives no wall time or peak memory of a flow run")

    routed = figures["nets"] - figures["unrouted"]
    lines = [f"layout of {block}, asap7, WC and BC corners, {figures['period']:.0f} ps",
             f"cells {figures['cells']:.0f}, cell area {figures['area']:.1f} um2, "
             f"utilization {100 * figures['area'] / figures['core']:.1f}% of the core",
             f"nets routed {routed:.0f} of {figures['nets']:.0f}, router DRC violations {drc}",
             f"setup WC {figures['setup WC']:+.1f} ps, BC {figures['setup BC']:+.1f} ps",
             f"hold WC {figures['hold WC']:+.1f} ps, BC {figures['hold BC']:+.1f} ps",
             f"wall time {sum(walls):.0f} s, peak memory {max(peaks) / 2**20:.1f} GB"]
    failures = [f"{key} slack {figures[key]:.1f} ps" for key in ("setup WC", "setup BC", "hold WC", "hold BC")
                if figures[key] < 0]
    if figures["unrouted"]:
        failures.append(f"{figures['unrouted']:.0f} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")
    return lines, failures


def main():
    kinds = {"synth": (synth, 2), "power": (power, 1), "pnr": (layout, 2)}
    if len(sys.argv) < 2 or sys.argv[1] not in kinds or len(sys.argv) != kinds[sys.argv[1]][1] + 2:
        sys.exit(__doc__.strip())
    kind = sys.argv[1]
    out = Path(sys.argv[2])
    try:
        lines, failures = kinds[kind][0](out, *sys.argv[3:])
    except (Broken, OSError) as error:
        print(f"{kind}: error: {error}", file=sys.stderr)
        return 1
    lines += ["", "result: " + ("fail, " + "; ".join(failures) if failures else "pass")]
    (out / "results.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
