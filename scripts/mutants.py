#!/usr/bin/env python3
import argparse
import csv
import difflib
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor, as_completed
from itertools import chain
from pathlib import Path

from run_tests import ROOT, run_logged

TABLE = ROOT / "dv" / "mutants" / "table.tsv"
PROOFS = ROOT / "dv" / "mutants" / "eqy"
OUT = ROOT / "build" / "mutants"
MAX_WAIVERS = 2
FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "waiver"]
UNITS = ["ctl", "lnk_rx", "twr_cal", "eg_find", "jet_find", "esum", "obj_sort", "out_fmt",
         "ro_buf", "mon"]
TIMEOUT = 1200
# by the time of their slowest row, build and eqy proof included
SLOWEST_FIRST = ["jet_find", "esum", "twr_cal", "eg_find", "lnk_rx", "obj_sort", "mon", "out_fmt",
                 "ro_buf", "ctl"]


def read_tsv(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))


# fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r" == ", " != "),
    ("ne-to-eq", r" != ", " == "),
    ("and-to-or", r" && ", " || "),
    ("or-to-and", r" \|\| ", " && "),
    ("lt-to-le", r" < ", " <= "),
    ("ge-to-gt", r" >= ", " > "),
    ("gt-to-ge", r" > ", " >= "),
    ("add-to-sub", r" \+ ", " - "),
    ("sub-to-add", r" - ", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("bitor-to-bitand", r" \| ", " & "),
    ("bitand-to-bitor", r" & ", " | "),
    ("xor-to-or", r" \^ ", " | "),
    ("drop-not", r"!(?!=)", ""),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|\?|valid|ready|enable|state|phase|commit|pending|running|"
                     r"start|sof|error|down|align|count|request|launch|sending|due|skew")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|property|endproperty|localparam|parameter|input|"
                  r"output|import|typedef|`|for\s*\()")
GUARD = re.compile(r"^\s*if\s*\(")
GUARD_BLOCK = re.compile(r"\bbegin\s*:\s*g_\w+")


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of the repository and\n"
                     "# must make its test fail, be proved equivalent by dv/mutants/eqy/<id>.eqy or\n"
                     "# carry a waiver (two at most); rows are only added, see scripts/mutants.py\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def unit_files(unit):
    folder = ROOT / "rtl" / unit
    return sorted(path for path in folder.glob("*.sv") if not path.name.endswith("_chk.sv"))


def elaboration_guards(lines):
    """Line numbers of generate-level if guards whose block raises $error."""
    guarded = set()
    for index, text in enumerate(lines):
        if not GUARD.match(text):
            continue
        last = index
        while "begin" not in lines[last] and last + 1 < len(lines) and last - index < 4:
            last += 1
        if not GUARD_BLOCK.search(lines[last]):
            continue
        indent = len(text) - len(text.lstrip())
        body = []
        for line in lines[last + 1:]:
            if line.strip().startswith("end") and len(line) - len(line.lstrip()) == indent:
                break
            body.append(line)
        if any("$error" in line for line in body):
            guarded.update(range(index + 1, last + 2))
    return guarded


def candidates(unit):
    found = []
    for path in unit_files(unit):
        lines = path.read_text().splitlines()
        # loop bounds only give out-of-range indices, and guards only stop elaboration
        guarded = elaboration_guards(lines)
        for number, text in enumerate(lines, 1):
            code = text.split("//", 1)[0]
            if not code.strip() or SKIP.match(code) or number in guarded:
                continue
            names = [name for name, pattern, _ in OPERATORS if re.search(pattern, code)]
            if names:
                kind = "control" if CONTROL.search(code) else "data"
                found.append((path.relative_to(ROOT).as_posix(), number, kind, names))
    return found


def shuffled(items):
    text = "\n".join(str(index) for index in range(len(items)))
    order = subprocess.run(["shuf"], input=text, capture_output=True, text=True, check=True).stdout
    return [items[int(index)] for index in order.split()]


def draw(units):
    rows = read_tsv(TABLE) if TABLE.is_file() else []
    drawn = {row["unit"] for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for unit in units:
        if unit in drawn:
            print(f"{unit}: already drawn, rows are only added by a new draw of another unit")
            continue
        pool = candidates(unit)
        if not pool:
            raise SystemExit(f"error: no mutable line in rtl/{unit}")
        # two control lines and one data line, or three of whatever exists
        wanted = ["control", "control", "data"] if next_id % 2 else ["control", "data", "data"]
        picked = []
        for kind in wanted:
            choices = [entry for entry in shuffled(pool) if entry[2] == kind and entry not in picked]
            if not choices:
                choices = [entry for entry in shuffled(pool) if entry not in picked]
            picked.append(choices[0])
        for file, number, kind, names in picked:
            name = shuffled(names)[0]
            _, pattern, replacement = next(op for op in OPERATORS if op[0] == name)
            old = (ROOT / file).read_text().splitlines()[number - 1]
            new = re.sub(pattern, replacement, old, count=1)
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": file,
                         "line": str(number), "operator": name, "old": old.strip(),
                         "new": new.strip(), "test": f"unit/{unit}", "waiver": ""})
            next_id += 1
    write_table(rows)


def make_copy(row):
    copy = OUT / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    lines[number - 1] = re.match(r"\s*", lines[number - 1])[0] + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def prune(copy):
    """Delete the copy but for its logs and result tables."""
    logs = copy.with_name(copy.name + ".logs")
    shutil.rmtree(logs, ignore_errors=True)
    keep = [copy / "mutant.log"]
    # eqy/gold and eqy/gate link to the repository and the copy, os.walk does not follow them
    for folder, folders, files in chain(os.walk(copy / "build"), os.walk(copy / "eqy")):
        folders[:] = [name for name in folders if name not in ("cases", "obj")]
        keep += [Path(folder) / name for name in files
                 if name.endswith((".log", ".tsv", ".txt")) or name == "command"]
    for path in keep:
        if path.is_file() and not path.is_symlink():
            (logs / path.relative_to(copy)).parent.mkdir(parents=True, exist_ok=True)
            path.rename(logs / path.relative_to(copy))
    shutil.rmtree(copy)
    if logs.is_dir():
        logs.rename(copy)


def prove(row, copy):
    """eqy with the repository as gold and the copy as gate."""
    work = copy / "eqy"
    work.mkdir()
    (work / "gold").symlink_to(ROOT)
    (work / "gate").symlink_to(copy)
    code, _ = run_logged(["eqy", "-f", "-j", "1", "-d", "run", str(PROOFS / f"{row['id']}.eqy")],
                         work / "eqy.log", work, TIMEOUT, dict(os.environ, TMPDIR="/tmp"))
    if code is None:
        return "survived", "eqy time-out"
    # eqy leaves a file named after its verdict
    verdicts = [name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                if (work / "run" / name).is_file()]
    partitions = work / "run" / "partition.list"
    count = len(partitions.read_text().splitlines()) if partitions.is_file() else 0
    if code or verdicts != ["PASS"] or not count:
        return "survived", f"eqy {' '.join(verdicts) or 'ERROR'}, see {os.path.relpath(work, ROOT)}/eqy.log"
    return "equivalent", f"eqy PASS on {count} partitions"


def judge(row, flags):
    copy = OUT / row["id"]
    if not make_copy(row):
        return "line gone", ""

    # the copy shares the compiler cache of the repository, so only the mutated code is compiled
    env = dict(os.environ, TEST_OUT=str(copy / "build" / "test"))
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    command = [sys.executable, "scripts/run_tests.py", "--tests", row["test"], "--jobs", "1",
               f"--verilator-flags={flags}"]
    code, _ = run_logged(command, copy / "mutant.log", copy, TIMEOUT, env)
    results = copy / "build" / "test" / "results.tsv"
    if code is None:
        return "undecided", "wall-clock time-out"
    tests = read_tsv(results) if results.is_file() else []
    if not tests:
        return "undecided", "no test result"
    reasons = [test["reason"] for test in tests if test["status"] != "PASS"]
    if not reasons:
        if (PROOFS / f"{row['id']}.eqy").is_file():
            return prove(row, copy)
        return "survived", ""
    if any(reason.startswith("build") for reason in reasons):
        return "no build", reasons[0]
    if any("time-out" in reason for reason in reasons):
        return "undecided", reasons[0]
    return "killed", reasons[0]


def run_one(row, flags):
    try:
        return row, *judge(row, flags)
    finally:
        prune(OUT / row["id"])


def changed_lines(base):
    """(file, line) of every RTL line added or changed since commit base."""
    diff = subprocess.run(["git", "diff", "-U0", base, "--", "rtl"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    lines, file = set(), None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            file = text[6:] if text.startswith("+++ b/") else None
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and file:
            first, count = int(hunk[1]), int(hunk[2] or 1)
            lines.update((file, number) for number in range(first, first + count))
    return lines


def draw_changed(base, count):
    """Add count rows on the lines changed since base, across the units, control lines first."""
    rows = read_tsv(TABLE)
    next_id = 1 + max(int(row["id"][1:]) for row in rows)
    taken = {(row["file"], int(row["line"])) for row in rows}
    changed = changed_lines(base)
    pool = [(unit, *entry) for unit in UNITS for entry in candidates(unit)
            if (entry[0], entry[1]) in changed and (entry[0], entry[1]) not in taken]
    if not pool:
        raise SystemExit(f"error: no mutable line changed since {base}")
    wanted = ["control" if index % 2 == 0 else "data" for index in range(count)]
    picked = []
    for kind in wanted:
        choices = [entry for entry in shuffled(pool) if entry[3] == kind and entry not in picked]
        if not choices:
            choices = [entry for entry in shuffled(pool) if entry not in picked]
        if choices:
            picked.append(choices[0])
    for unit, file, number, kind, names in picked:
        name = shuffled(names)[0]
        _, pattern, replacement = next(op for op in OPERATORS if op[0] == name)
        old = (ROOT / file).read_text().splitlines()[number - 1]
        new = re.sub(pattern, replacement, old, count=1)
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": file,
                     "line": str(number), "operator": name, "old": old.strip(), "new": new.strip(),
                     "test": f"unit/{unit}", "waiver": ""})
        print(f"M{next_id:02d} {unit} {kind} {file}:{number} {name}")
        next_id += 1
    write_table(rows)


def renumber(base):
    """Follow rows whose line moved since commit base, where the table was last right."""
    rows = read_tsv(TABLE)
    for row in rows:
        lines = (ROOT / row["file"]).read_text().splitlines()
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1].strip() == row["old"]:
            continue
        before = subprocess.run(["git", "show", f"{base}:{row['file']}"], cwd=ROOT, capture_output=True,
                                text=True, check=True).stdout.splitlines()
        moved = None
        for block in difflib.SequenceMatcher(None, before, lines, autojunk=False).get_matching_blocks():
            if block.a < number <= block.a + block.size:
                moved = number - block.a + block.b
        if moved and lines[moved - 1].strip() == row["old"]:
            print(f"{row['id']} {row['file']}: line {number} moved to {moved}")
            row["line"] = str(moved)
        else:
            print(f"{row['id']} {row['file']}: line {number} changed, left as it is")
    write_table(rows)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--draw", nargs="+", metavar="UNIT", help="add the rows of these units and stop")
    parser.add_argument("--draw-changed", metavar="BASE",
                        help="add rows on the RTL lines changed since commit BASE and stop")
    parser.add_argument("--count", type=int, default=5, help="rows of --draw-changed")
    parser.add_argument("--renumber", metavar="BASE",
                        help="follow rows whose line moved since commit BASE and stop")
    parser.add_argument("--passed", type=Path, help="run only the units listed in this file")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--verilator-flags", default="", help="as given to run_tests.py")
    args = parser.parse_args()
    if args.renumber:
        renumber(args.renumber)
        return 0
    if args.draw_changed:
        draw_changed(args.draw_changed, args.count)
        return 0
    if args.draw:
        unknown = [unit for unit in args.draw if unit not in UNITS]
        if unknown:
            raise SystemExit(f"error: no unit {' '.join(unknown)}")
        draw(args.draw)
        return 0
    rows = read_tsv(TABLE)
    if args.passed:
        if not args.passed.is_file():
            raise SystemExit(f"error: {args.passed} is missing, run make test first")
        units = args.passed.read_text().split()
        rows = [row for row in rows if row["unit"] in units]
        if not rows:
            print(f"mutants: no rows for the units that passed ({' '.join(units) or 'none'})")
            return 0
    OUT.mkdir(parents=True, exist_ok=True)

    outcomes = {}
    order = sorted(rows, key=lambda row: (SLOWEST_FIRST + [row["unit"]]).index(row["unit"]))
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for future in as_completed([pool.submit(run_one, row, args.verilator_flags) for row in order]):
            row, outcome, reason = future.result()
            outcomes[row["id"]] = outcome
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {outcome}"
                  + (f" ({reason})" if reason else ""), flush=True)

    # a survivor is accepted with a waiver, anything else but a kill or a proof fails
    waived = [row for row in rows if outcomes[row["id"]] == "survived" and row["waiver"]]
    bad = [row for row in rows if outcomes[row["id"]] not in ("killed", "equivalent") and row not in waived]
    for row in waived:
        print(f"{row['id']} survived, waived: {row['waiver']}")
    waivers = [row["id"] for row in read_tsv(TABLE) if row["waiver"]]
    if len(waivers) > MAX_WAIVERS:
        print(f"error: {len(waivers)} waivers in the table ({' '.join(waivers)}), at most {MAX_WAIVERS}")
    print(f"mutants: {list(outcomes.values()).count('killed')} killed, "
          f"{list(outcomes.values()).count('equivalent')} proved equivalent, {len(waived)} waived, "
          f"{len(bad) + (len(waivers) > MAX_WAIVERS)} not accepted")
    return 1 if bad or len(waivers) > MAX_WAIVERS else 0


if __name__ == "__main__":
    sys.exit(main())
