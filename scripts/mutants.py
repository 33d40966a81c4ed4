#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table and run them against their tests.

The mutants are deliberate test bugs. Each is applied to a copy of the
repository, never to the design itself. A row is accepted when its test kills
it, when it survives and its eqy proof (dv/mutants/eqy/<id>.eqy) shows it
equivalent to the design, or when it survives with a written waiver.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).absolute().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
PROOFS = ROOT / "dv" / "mutants" / "eqy"
MAX_WAIVERS = 2
FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "waiver"]
UNITS = ["ctl", "lnk_rx", "twr_cal", "eg_find", "jet_find", "esum", "obj_sort", "out_fmt",
         "ro_buf", "mon"]
SHARE = 3
# units by the time of their slowest mutant, build and eqy proof included, slowest first
SLOW = ["jet_find", "esum", "twr_cal", "eg_find", "lnk_rx", "obj_sort", "mon", "out_fmt", "ro_buf",
        "ctl"]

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


def read_table():
    if not TABLE.is_file():
        return []
    with open(TABLE, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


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
    rows = read_table()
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


def apply(row, copy):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def make_copy(row, outdir):
    copy = outdir / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    if apply(row, copy):
        return copy
    shutil.rmtree(copy, ignore_errors=True)
    return None


def prune(copy):
    """Delete a mutant copy once its verdict is known, except its logs and result tables."""
    keep = [copy / "mutant.log"]
    # eqy/gold and eqy/gate are links to the repository and the copy, and os.walk does not
    # follow them
    for base in (copy / "build", copy / "eqy"):
        for folder, folders, files in os.walk(base):
            folders[:] = [name for name in folders if name not in ("cases", "obj")]
            keep += [Path(folder) / name for name in files
                     if name.endswith((".log", ".tsv", ".txt")) or name == "command"]
    staging = copy.with_name(copy.name + ".logs")
    shutil.rmtree(staging, ignore_errors=True)
    for path in keep:
        if path.is_file() and not path.is_symlink():
            target = staging / path.relative_to(copy)
            target.parent.mkdir(parents=True, exist_ok=True)
            path.rename(target)
    shutil.rmtree(copy, ignore_errors=True)
    if copy.exists():
        print(f"note: {os.path.relpath(copy, ROOT)} could not be deleted whole, its logs are in "
              f"{os.path.relpath(staging, ROOT)}", flush=True)
    elif staging.is_dir():
        staging.rename(copy)


def prove(row, copy, timeout):
    """Run the eqy proof of a row with the repository as gold and the copy as gate."""
    config = PROOFS / f"{row['id']}.eqy"
    work = copy / "eqy"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir()
    (work / "gold").symlink_to(ROOT)
    (work / "gate").symlink_to(copy)
    command = ["eqy", "-f", "-j", "1", "-d", "run", str(config)]
    log = work / "eqy.log"
    try:
        with open(log, "w") as handle:
            # eqy starts make, yosys and sby, so a time-out ends the whole process group
            process = subprocess.Popen(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, env=dict(os.environ, TMPDIR="/tmp"),
                                       start_new_session=True)
            try:
                code = process.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, 9)
                process.wait()
                return False, "eqy time-out"
    except FileNotFoundError:
        return False, "eqy is not installed"
    # eqy leaves a file named after its verdict in the work folder
    verdicts = [name for name in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
                if (work / "run" / name).is_file()]
    partitions = work / "run" / "partition.list"
    count = len(partitions.read_text().splitlines()) if partitions.is_file() else 0
    if code != 0 or verdicts != ["PASS"] or count == 0:
        return False, f"eqy {' '.join(verdicts) or 'ERROR'}, see {os.path.relpath(log, ROOT)}"
    return True, f"eqy PASS on {count} partitions"


def run_one(row, outdir, timeout, flags, keep):
    copy = make_copy(row, outdir)
    if copy is None:
        return row, "line gone", ""
    try:
        return judge(row, copy, timeout, flags)
    finally:
        if not keep:
            prune(copy)


def judge(row, copy, timeout, flags):
    command = [sys.executable, "scripts/run_tests.py", "--tests", row["test"], "--jobs", "1"]
    if flags:
        command.append(f"--verilator-flags={flags}")
    # the copy shares the compiler cache of the repository, so only the mutated code is compiled
    env = dict(os.environ, TEST_OUT=str(copy / "build" / "test"))
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    with open(copy / "mutant.log", "w") as log:
        process = subprocess.Popen(command, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=env, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # the runner stops its own builds and runs on SIGTERM, so they are gone before the
            # copy is deleted
            process.terminate()
            try:
                process.wait(timeout=60)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, 9)
                process.wait()
            return row, "undecided", "wall-clock time-out"
    results = copy / "build" / "test" / "results.tsv"
    if not results.is_file():
        return row, "undecided", "no results"
    with open(results, newline="") as handle:
        tests = list(csv.DictReader(handle, delimiter="\t"))
    if not tests:
        return row, "undecided", "no test ran"
    reasons = [test["reason"] for test in tests if test["status"] != "PASS"]
    if not reasons:
        if not (PROOFS / f"{row['id']}.eqy").is_file():
            return row, "survived", ""
        proved, note = prove(row, copy, timeout)
        return row, "equivalent" if proved else "survived", note
    if any(reason.startswith("build") for reason in reasons):
        return row, "no build", reasons[0]
    if any("time-out" in reason for reason in reasons):
        return row, "undecided", reasons[0]
    return row, "killed", reasons[0]


def run(units, outdir, jobs, timeout, flags, keep):
    rows = [row for row in read_table() if not units or row["unit"] in units]
    if not rows:
        print("mutants: no rows for " + (" ".join(units) if units else "any unit"))
        return 0
    outdir.mkdir(parents=True, exist_ok=True)
    results = []
    # slowest units first
    order = sorted(rows, key=lambda row: SLOW.index(row["unit"]) if row["unit"] in SLOW else len(SLOW))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_one, row, outdir, timeout, flags, keep) for row in order]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, reason = future.result()
            results.append((row, outcome, reason))
            note = f" ({reason})" if reason else ""
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {outcome}{note}",
                  flush=True)
    results.sort(key=lambda result: rows.index(result[0]))
    bad = 0
    waived = 0
    for row, outcome, _ in results:
        if outcome == "survived" and row["waiver"]:
            waived += 1
            print(f"{row['id']} survived, waived: {row['waiver']}")
        elif outcome not in ("killed", "equivalent"):
            bad += 1
    waivers = [row["id"] for row in read_table() if row["waiver"]]
    if len(waivers) > MAX_WAIVERS:
        print(f"error: {len(waivers)} waivers in the table ({' '.join(waivers)}), at most {MAX_WAIVERS}")
        bad += 1
    killed = sum(1 for _, outcome, _ in results if outcome == "killed")
    proved = sum(1 for _, outcome, _ in results if outcome == "equivalent")
    print(f"mutants: {killed} killed, {proved} proved equivalent, {waived} waived, "
          f"{bad} not accepted")
    return 1 if bad else 0


def prove_rows(ids, outdir, timeout, keep):
    rows = {row["id"]: row for row in read_table()}
    failed = 0
    for ident in ids:
        if ident not in rows:
            raise SystemExit(f"error: no row {ident} in {TABLE.relative_to(ROOT)}")
        if not (PROOFS / f"{ident}.eqy").is_file():
            raise SystemExit(f"error: {(PROOFS / f'{ident}.eqy').relative_to(ROOT)} does not exist")
        outdir.mkdir(parents=True, exist_ok=True)
        copy = make_copy(rows[ident], outdir)
        if copy is None:
            print(f"{ident}: line gone")
            failed += 1
            continue
        try:
            proved, note = prove(rows[ident], copy, timeout)
        finally:
            if not keep:
                prune(copy)
        print(f"{ident}: {'proved equivalent' if proved else 'not proved'} ({note})", flush=True)
        failed += 0 if proved else 1
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--draw", nargs="*", metavar="UNIT", help="draw the share of these units")
    parser.add_argument("--units", nargs="*", default=[], help="run only these units")
    parser.add_argument("--prove", nargs="+", metavar="ID", help="run only the eqy proof of these rows")
    parser.add_argument("--outdir", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--verilator-flags", default="",
                        help="extra Verilator options for the mutant builds, as given to run_tests.py")
    parser.add_argument("--keep-copies", action="store_true",
                        help="keep each mutant copy and its build instead of only its logs")
    args = parser.parse_args()
    if args.draw is not None:
        unknown = [unit for unit in args.draw if unit not in UNITS]
        if unknown:
            raise SystemExit(f"error: unknown units {unknown}")
        draw(args.draw)
        return 0
    if args.prove:
        return prove_rows(args.prove, ROOT / args.outdir, args.timeout, args.keep_copies)
    return run(args.units, ROOT / args.outdir, max(1, args.jobs), args.timeout, args.verilator_flags,
               args.keep_copies)


if __name__ == "__main__":
    sys.exit(main())
