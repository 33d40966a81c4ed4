#!/usr/bin/env python3
"""Merge the coverage data of a test run and report RTL line, branch and cover-point coverage."""

import argparse
import csv
import fnmatch
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).absolute().parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
COVER_DIR = ROOT / "dv" / "coverage"
TARGET = 90.0
COVER = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.M)
MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)


def fail(message):
    raise SystemExit(f"error: {message}")


def read_exclusions():
    if not EXCLUSIONS.is_file():
        fail(f"{EXCLUSIONS.relative_to(ROOT)} does not exist")
    rules = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        pattern, _, reason = line.partition("#")
        pattern, reason = pattern.strip(), reason.strip()
        match = re.fullmatch(r"(rtl/\S+?)(?::(\d+)-(\d+))?", pattern)
        if not match or not reason:
            fail(f"{EXCLUSIONS.relative_to(ROOT)}:{number}: expected "
                 f"'rtl/<path pattern>[:<first>-<last>]  # reason', got '{line}'")
        first = int(match.group(2)) if match.group(2) else 0
        last = int(match.group(3)) if match.group(3) else sys.maxsize
        rules.append({"line": number, "text": pattern, "path": match.group(1),
                      "first": first, "last": last, "reason": reason, "lines": 0, "branches": 0})
    return rules


def excluded(rules, path, line):
    for rule in rules:
        if fnmatch.fnmatchcase(path, rule["path"]) and rule["first"] <= line <= rule["last"]:
            return rule
    return None


def unit_of(path):
    parts = Path(path).parts
    if len(parts) > 2:
        return parts[1]
    return {"il_l1calo.sv": "top", "il_pkg.sv": "pkg"}.get(parts[-1], parts[-1])


def verilator_coverage(arguments, log):
    result = subprocess.run(["verilator_coverage", *arguments], cwd=ROOT, capture_output=True,
                            text=True)
    log.write(" ".join(["verilator_coverage", *arguments]) + "\n" + result.stdout + result.stderr)
    if result.returncode != 0:
        fail(f"verilator_coverage {arguments[0]} failed: {(result.stderr or result.stdout).strip()}")


def read_points(path):
    """Records of a coverage data file as (fields, count)."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C "):
            if line.startswith("#") or not line.strip():
                continue
            fail(f"{path}:{number}: unparsed line")
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        points.append((fields, int(match.group(2))))
    return points


def read_lines(info):
    """Line hits of an lcov info file: {(file, line): count}."""
    lines = {}
    source = None
    for number, text in enumerate(info.read_text().splitlines(), 1):
        if text.startswith("SF:"):
            source = text[3:]
        elif text.startswith("DA:"):
            if source is None:
                fail(f"{info}:{number}: DA outside a source record")
            line, count = text[3:].split(",")[:2]
            key = (source, int(line))
            lines[key] = max(lines.get(key, 0), int(count))
        elif text == "end_of_record":
            source = None
        elif not re.match(r"(TN|FN|FNDA|FNF|FNH|BRDA|BRF|BRH|LF|LH):", text):
            fail(f"{info}:{number}: unparsed line '{text}'")
    return lines


def expected_cover_points():
    points = {}
    for path in sorted(COVER_DIR.glob("*.sv")):
        text = path.read_text()
        for match in COVER.finditer(text):
            modules = [module for module in MODULE.finditer(text) if module.start() < match.start()]
            points[(str(path.relative_to(ROOT)), match.group(1))] = modules[-1].group(1) if modules else "?"
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", default="build/cov/test", help="output folder of the coverage test run")
    parser.add_argument("--out", default="build/coverage")
    args = parser.parse_args()
    tests_dir = (ROOT / args.tests).resolve()
    out = (ROOT / args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    if not shutil.which("verilator_coverage"):
        fail("verilator_coverage is not on PATH")
    for stale in ("report.txt", "merged.dat", "coverage.info", "missed.txt"):
        (out / stale).unlink(missing_ok=True)
    problems = []

    # tests and their data
    results = tests_dir / "results.tsv"
    if not results.is_file():
        fail(f"{results} does not exist, the coverage test run did not finish")
    with open(results, newline="") as handle:
        tests = list(csv.DictReader(handle, delimiter="\t"))
    if not tests:
        fail(f"{results} lists no test")
    data = []
    for test in tests:
        # the model checks simulate nothing
        if test["test"].startswith("model/"):
            continue
        dat = tests_dir / test["test"] / "coverage.dat"
        if dat.is_file():
            data.append(dat)
        else:
            problems.append(f"no coverage data from {test['test']} ({test['status']} {test['reason']})".strip())
    if not data:
        fail("no test wrote coverage data")

    # merge with verilator_coverage
    merged = out / "merged.dat"
    info = out / "coverage.info"
    with open(out / "verilator_coverage.log", "w") as log:
        verilator_coverage(["--write", str(merged), *map(str, data)], log)
        verilator_coverage(["--write-info", str(info), str(merged)], log)
        verilator_coverage(["--annotate", str(out / "annotate"), "--annotate-min", "1", str(merged)], log)

    rules = read_exclusions()
    units = defaultdict(lambda: {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0})
    missed = defaultdict(list)

    # lines, from the DA records of the info file
    for (path, line), count in sorted(read_lines(info).items()):
        if not path.startswith("rtl/"):
            continue
        rule = excluded(rules, path, line)
        if rule:
            rule["lines"] += 1
            continue
        unit = units[unit_of(path)]
        unit["lines"] += 1
        unit["lines_hit"] += count > 0
        if not count:
            missed[path].append(f"line {line}")

    # branches: every arm of an if, case or ?: in the merged data, summed over instances
    arms = defaultdict(int)
    user = defaultdict(lambda: [0, 0, 0])
    for fields, count in read_points(merged):
        kind, path = fields.get("t"), fields.get("f", "")
        if kind == "user":
            entry = user[(path, fields.get("o", ""))]
            entry[0] += count
            entry[1] += 1
            entry[2] += count > 0
        elif kind in ("line", "branch") and path.startswith("rtl/") and fields.get("o") != "block":
            arms[(path, int(fields["l"]), fields.get("n", ""), fields["o"])] += count
    for (path, line, column, arm), count in sorted(arms.items()):
        rule = excluded(rules, path, line)
        if rule:
            rule["branches"] += 1
            continue
        unit = units[unit_of(path)]
        unit["branches"] += 1
        unit["branches_hit"] += count > 0
        if not count:
            missed[path].append(f"{arm} at line {line}")

    for rule in rules:
        if rule["lines"] + rule["branches"] == 0:
            problems.append(f"exclusion {rule['text']} ({EXCLUSIONS.name} line {rule['line']}) "
                            f"matches no coverage point")

    # report
    report = []
    total = {key: sum(unit[key] for unit in units.values())
             for key in ("lines", "lines_hit", "branches", "branches_hit")}
    report.append(f"{'unit':<10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    below = []
    for name, unit in sorted(units.items()) + [("overall", total)]:
        line_share = percent(unit["lines_hit"], unit["lines"])
        branch_share = percent(unit["branches_hit"], unit["branches"])
        cells = []
        for hit, count, share in ((unit["lines_hit"], unit["lines"], line_share),
                                  (unit["branches_hit"], unit["branches"], branch_share)):
            cells.append(f"{f'{hit}/{count}':>15} {'-' if share is None else f'{share:.1f}':>6}")
            if share is not None and share < TARGET:
                below.append(name)
        report.append(f"{name:<10} {cells[0]} {cells[1]}")
    report.append("")
    report.append(f"excluded ({EXCLUSIONS.relative_to(ROOT)}):")
    for rule in rules:
        report.append(f"  {rule['text']}: {rule['lines']} lines, {rule['branches']} branches, {rule['reason']}")

    report.append("")
    report.append("cover points (hits, instances hit of instances):")
    expected = expected_cover_points()
    cover_missed = []
    for (path, name), module in sorted(expected.items(), key=lambda item: (item[1], item[0][1])):
        if (path, name) not in user:
            report.append(f"  {module}.{name}: not built, its module is bound to nothing in these tests")
            cover_missed.append(name)
            continue
        hits, instances, instances_hit = user[(path, name)]
        mark = "" if hits else "  << not hit"
        report.append(f"  {module}.{name}: {hits}, {instances_hit} of {instances}{mark}")
        if not hits:
            cover_missed.append(name)
    for (path, name) in sorted(set(user) - set(expected)):
        report.append(f"  {path}:{name}: {user[(path, name)][0]} (not in dv/coverage)")

    with open(out / "missed.txt", "w") as handle:
        for path in sorted(missed):
            handle.write(f"{path}: {', '.join(missed[path])}\n")

    if below:
        problems.append(f"below {TARGET:.0f}%: {', '.join(dict.fromkeys(below))}")
    if cover_missed:
        problems.append(f"cover points not hit: {', '.join(cover_missed)}")
    report.append("")
    report.append(f"data from {len(data)} of {len(tests)} tests, merged in {merged.relative_to(ROOT)}, "
                  f"uncovered lines and arms in {(out / 'missed.txt').relative_to(ROOT)}")
    for problem in problems:
        report.append(f"fail: {problem}")
    covered_points = len(expected) - len(cover_missed)
    summary = (f"coverage: lines {percent(total['lines_hit'], total['lines']) or 0:.1f}%, "
               f"branches {percent(total['branches_hit'], total['branches']) or 0:.1f}%, "
               f"cover points {covered_points} of {len(expected)}, "
               f"{'failed' if problems else 'passed'}")
    report.append(summary)
    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
