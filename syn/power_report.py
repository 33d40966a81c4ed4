#!/usr/bin/env python3
"""Collect the power results of one syn/power.sh run."""

import argparse
import json
import re
import sys
from pathlib import Path

TARGET_RATIO = 0.40
GROUPS = ("Clock", "Sequential", "Combinational", "Macro", "Total")
UNITS = ("u_lnk_rx", "u_twr_cal", "u_eg_find", "u_jet_find", "u_esum", "u_obj_sort", "u_out_fmt",
         "u_ro_buf", "u_mon", "u_ctl")
CYCLES_PER_CROSSING = 9
WINDOW = re.compile(r"power window: cycles (\d+) to (\d+), (\d+) crossings, outputs compared in "
                    r"(\d+) cycles, (\d+) mismatches$")
TIMESTAMP = re.compile(rb"^#(\d+)\s*$", re.M)


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def read_power(case):
    path = case / "power.json"
    try:
        groups = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} cannot be parsed: {error}") from error
    power = {}
    for group in GROUPS:
        if group not in groups:
            raise ReportError(f"{path} has no group {group}")
        for part in ("internal", "switching", "leakage", "total"):
            value = groups[group].get(part)
            if not isinstance(value, (int, float)):
                raise ReportError(f"{path}: {group} has no {part} power")
        power[group] = groups[group]
    return power


def read_units(case):
    path = case / "units.json"
    try:
        rows = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} cannot be parsed: {error}") from error
    power = {}
    for row in rows:
        if row.get("name") in UNITS and isinstance(row.get("total"), (int, float)):
            power[row["name"]] = row
    missing = [unit for unit in UNITS if unit not in power]
    if missing:
        raise ReportError(f"{path} has no power for {', '.join(missing)}")
    return power


def read_annotation(case):
    counts = {}
    for line in read_text(case / "annotation.txt").splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in ("vcd", "unannotated") and words[1].isdigit():
            counts[words[0]] = int(words[1])
    for key in ("vcd", "unannotated"):
        if key not in counts:
            raise ReportError(f"{case / 'annotation.txt'} has no {key} line")
    return counts


def read_window(case):
    for line in read_text(case / "replay.log").splitlines():
        match = WINDOW.match(line)
        if match:
            return [int(value) for value in match.groups()]
    raise ReportError(f"{case / 'replay.log'} has no power window line")


def trace_span(case):
    """First and last time stamp of the trace, in ps."""
    path = case / "activity.vcd"
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    first = None
    scale = None
    words = []
    with path.open("rb") as trace:
        for line in trace:
            if scale is None and (words or line.startswith(b"$timescale")):
                words += line.split()
                if b"$end" in words:
                    scale = b"".join(words[1:words.index(b"$end")])
            match = TIMESTAMP.match(line)
            if match:
                first = int(match.group(1))
                break
        if scale != b"1ps":
            raise ReportError(f"{path} does not have a 1 ps time scale")
        trace.seek(0, 2)
        trace.seek(max(0, trace.tell() - (1 << 26)))
        stamps = TIMESTAMP.findall(trace.read())
    if first is None or not stamps:
        raise ReportError(f"{path} has no time stamps")
    return first, int(stamps[-1])


def watts(value):
    return f"{value * 1e3:.3f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--cases", required=True, nargs=2, help="low and full occupancy")
    parser.add_argument("--crossings", required=True, type=int)
    parser.add_argument("--period", required=True, type=int)
    parser.add_argument("--run-time", required=True, type=int)
    args = parser.parse_args()

    results = {}
    failures = []
    try:
        for name in args.cases:
            case = args.out / name
            first, last = trace_span(case)
            window = read_window(case)
            results[name] = {
                "power": read_power(case),
                "units": read_units(case),
                "annotation": read_annotation(case),
                "window": window,
                "span": last - first,
            }
    except (ReportError, OSError) as error:
        print(f"power: error: {error}", file=sys.stderr)
        return 1

    expected_span = args.crossings * CYCLES_PER_CROSSING * args.period
    lines = [f"power of il_l1calo, asap7 RVT slow corner (SS), clock {args.period} ps, "
             f"activity of {args.crossings} crossings of gate-level simulation",
             f"run time: {args.run_time} s", ""]
    header = ["case", "clock_mw", "sequential_mw", "combinational_mw", "macro_mw", "total_mw",
              "leakage_mw", "pins_annotated", "pins_unannotated", "cycles_compared", "mismatches"]
    rows = []
    for name in args.cases:
        result = results[name]
        power = result["power"]
        start, end, crossings, compared, mismatches = result["window"]
        rows.append([name] + [watts(power[group]["total"]) for group in GROUPS]
                    + [watts(power["Total"]["leakage"]), result["annotation"]["vcd"],
                       result["annotation"]["unannotated"], compared, mismatches])
        if crossings != args.crossings or end - start != crossings * CYCLES_PER_CROSSING:
            failures.append(f"{name}: window of {end - start} cycles")
        if result["span"] != expected_span:
            failures.append(f"{name}: trace spans {result['span']} ps, expected {expected_span} ps")
        if compared != end - start or mismatches:
            failures.append(f"{name}: {mismatches} output mismatches in {compared} cycles")
        if result["annotation"]["vcd"] == 0 or result["annotation"]["unannotated"]:
            failures.append(f"{name}: {result['annotation']['unannotated']} pins without activity")
        if power["Total"]["total"] <= 0:
            failures.append(f"{name}: no power")

    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    for row in [header, ["-" * width for width in widths]] + rows:
        lines.append("  ".join(str(value).rjust(width) if index else str(value).ljust(width)
                               for index, (value, width) in enumerate(zip(row, widths))).rstrip())

    # per unit, with its clock gates and macros, and what lies outside the units
    lines += ["", "unit power in mW (internal + switching, leakage, total)"]
    unit_rows = [["unit"] + [f"{name}_{part}" for name in args.cases
                             for part in ("dynamic", "leakage", "total")]]
    for unit in UNITS + ("top",):
        row = [unit]
        for name in args.cases:
            if unit == "top":
                total = results[name]["power"]["Total"]
                units = results[name]["units"].values()
                part = {key: total[key] - sum(entry[key] for entry in units)
                        for key in ("internal", "switching", "leakage", "total")}
            else:
                part = results[name]["units"][unit]
            row += [watts(part["internal"] + part["switching"]), watts(part["leakage"]),
                    watts(part["total"])]
        unit_rows.append(row)
    widths = [max(len(row[i]) for row in unit_rows) for i in range(len(unit_rows[0]))]
    for row in unit_rows[:1] + [["-" * width for width in widths]] + unit_rows[1:]:
        lines.append("  ".join(value.rjust(width) if index else value.ljust(width)
                               for index, (value, width) in enumerate(zip(row, widths))).rstrip())

    low, full = (results[name]["power"]["Total"]["total"] for name in args.cases)
    ratio = low / full if full > 0 else float("inf")
    lines += ["", f"ratio {args.cases[0]} / {args.cases[1]}: {ratio * 100:.1f}% "
              f"(target at most {TARGET_RATIO * 100:.0f}%)"]
    if ratio > TARGET_RATIO:
        failures.append(f"ratio {ratio * 100:.1f}% above {TARGET_RATIO * 100:.0f}%")
    lines += ["", "result: " + ("fail, " + "; ".join(failures) if failures else "pass")]

    (args.out / "results.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
