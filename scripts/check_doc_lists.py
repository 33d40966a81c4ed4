#!/usr/bin/env python3
import ast
import csv
import re
import sys
from pathlib import Path

ROOT = Path(__file__).absolute().parent.parent
DOC = ROOT / "doc" / "verification.rst"
HEADING = re.compile(r"([=\-~^\"'`])\1{2,}")
ROW = re.compile(r"^(\s*)\* - (.*)$")


class Failure(Exception):
    pass


def sections(lines):
    """Heading title to its body lines, up to the next heading of any level."""
    starts = [index for index in range(len(lines) - 1)
              if lines[index].strip() and HEADING.fullmatch(lines[index + 1].strip())
              and len(lines[index + 1].strip()) >= len(lines[index].strip())]
    found = {}
    for number, start in enumerate(starts):
        end = starts[number + 1] if number + 1 < len(starts) else len(lines)
        found.setdefault(lines[start].strip(), lines[start + 2:end])
    return found


def first_cells(body):
    """The first cell of every list-table row, continuation lines joined."""
    cells = []
    for index, line in enumerate(body):
        match = ROW.match(line)
        if not match:
            continue
        text, indent = [match[2]], len(match[1]) + 4
        for following in body[index + 1:]:
            stripped = following.strip()
            if not stripped or stripped.startswith("- ") or len(following) - len(following.lstrip()) < indent:
                break
            text.append(stripped)
        cells.append(" ".join(text))
    return cells


def literals(text):
    return re.findall(r"``([^`]+)``", text)


def read_list(path):
    names = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if text and not re.fullmatch(r"\w+", text):
            raise Failure(f"{path.relative_to(ROOT)}:{number}: unparsed line '{line}'")
        names += [text] if text else []
    if not names:
        raise Failure(f"{path.relative_to(ROOT)} names no test")
    return names


def unit_tests():
    # the ids of scripts/run_tests.py: unit/<unit> from tb.f, unit/<unit>_<variant> from tb_<variant>.f
    ids = []
    for folder in sorted(path for path in (ROOT / "dv" / "unit").iterdir() if path.is_dir()):
        variants = [path.stem[2:] for path in sorted(folder.glob("tb*.f"))]
        if "" not in variants:
            raise Failure(f"{folder.relative_to(ROOT)} has no tb.f")
        ids += [f"unit/{folder.name}{variant}" for variant in variants if not variant or variant.startswith("_")]
    return ids


def model_checks():
    tree = ast.parse((ROOT / "scripts" / "run_tests.py").read_text())
    for node in tree.body:
        if isinstance(node, ast.Assign) and any(getattr(target, "id", "") == "MODEL_CHECKS"
                                                for target in node.targets):
            return [f"model/{name}" for name in ast.literal_eval(node.value)]
    raise Failure("scripts/run_tests.py has no MODEL_CHECKS")


def proof_tasks():
    tasks = []
    files = sorted((ROOT / "dv" / "formal").glob("*.sby"))
    if not files:
        raise Failure("no proofs found (dv/formal/*.sby)")
    for path in files:
        names, inside = [], False
        for number, line in enumerate(path.read_text().splitlines(), 1):
            text = line.split("#", 1)[0].strip()
            if text.startswith("["):
                inside = text == "[tasks]"
            elif inside and text:
                if ":" in text:
                    raise Failure(f"{path.relative_to(ROOT)}:{number}: unparsed task line '{line}'")
                names.append(text.split()[0])
        tasks += [f"{path.stem} {name}" for name in names] or [path.stem]
    return tasks


def mutant_rows():
    path = ROOT / "dv" / "mutants" / "table.tsv"
    with open(path, newline="") as handle:
        rows = list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))
    if not rows or any(not re.fullmatch(r"M\d+", row.get("id") or "") for row in rows):
        raise Failure(f"{path.relative_to(ROOT)}: missing or unparsed id column")
    return [row["id"] for row in rows]


def cover_points():
    points = []
    for path in sorted((ROOT / "dv" / "coverage").glob("*.sv")):
        points += re.findall(r"^\s*(\w+)\s*:\s*cover\s+property\b", path.read_text(), re.M)
    if not points:
        raise Failure("no cover property found in dv/coverage")
    return points


def compare(problems, found, section, kind, expected, named):
    """Every expected item must be named in a row of the section, and every row must name one."""
    if section not in found:
        problems.append(f"section '{section}' is missing")
        return
    for item in expected:
        if item not in named:
            problems.append(f"{kind} {item} is not named in section '{section}'")
    for item in sorted(set(named) - set(expected)):
        problems.append(f"section '{section}' names {kind} {item}, which does not exist")


def main():
    lines = DOC.read_text().splitlines()
    found, problems = sections(lines), []

    def cells(title):
        return first_cells(found.get(title, []))

    def names(title):
        return [name for cell in cells(title) for name in literals(cell)]

    top = read_list(ROOT / "dv" / "tb" / "tests.list")
    compare(problems, found, "Top-level tests", "test", [f"top/{name}" for name in top],
            [f"top/{name}" for name in names("Top-level tests")])
    reduced = read_list(ROOT / "dv" / "tb" / "tests_reduced.list")
    compare(problems, found, "Reduced build", "test", [f"top_reduced/{name}" for name in reduced],
            [f"top_reduced/{name}" for name in names("Reduced build")])
    compare(problems, found, "Unit testbenches", "test", unit_tests(), names("Unit testbenches"))

    files = [path.name for path in sorted((ROOT / "dv" / "model" / "tests").glob("check_*.py"))]
    compare(problems, found, "Model checks", "model check", model_checks() + files,
            [name for name in names("Model checks") if name.startswith("model/") or name.endswith(".py")])

    # a proof row names its file and task, and the checker tables of the section name one module
    proofs = {path.stem for path in (ROOT / "dv" / "formal").glob("*.sby")}
    rows = [" ".join(literals(cell)) for cell in cells("Proof results")
            if re.fullmatch(r"``\w+``( ``\w+``)?", cell.strip())]
    compare(problems, found, "Proof results", "proof task", proof_tasks(),
            [row for row in rows if " " in row or row in proofs])

    compare(problems, found, "Mutants", "mutant row", mutant_rows(),
            [cell.strip() for cell in cells("Mutants") if re.fullmatch(r"M\d+", cell.strip())])
    compare(problems, found, "Cover points", "cover point", cover_points(), names("Cover points"))

    for problem in problems:
        print(f"error: {DOC.relative_to(ROOT)}: {problem}")
    print(f"doc lists: {'failed' if problems else 'clean'}")
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError) as error:
        print(f"error: {error}")
        print("doc lists: failed")
        sys.exit(1)
