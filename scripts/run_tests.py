#!/usr/bin/env python3
"""Build and run the unit testbenches and the top-level tests with Verilator."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).absolute().parent.parent
OUT = Path(os.environ.get("TEST_OUT", ROOT / "build" / "test")).resolve()
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
TOP_DIR = ROOT / "dv" / "tb"
NAME = re.compile(r"^[A-Za-z0-9_]+$")

# the top-level testbench and its builds: id prefix, bench name, command file, test list and the
# options that make the model write cases for that build
TOP_BUILDS = (
    ("top", "tb_l1calo", "tb.f", "tests.list", []),
    ("top_reduced", "tb_l1calo_reduced", "tb_reduced.f", "tests_reduced.list",
     ["--geometry", "reduced"]),
)

# checks of the model and the header against the specification, run with Python and nothing to
# build: id name and script
MODEL_CHECKS = (
    ("regs", "dv/model/tests/check_regs.py"),
)

VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "--timescale", "1ns/1ps",
    "-Wno-fatal",
    # large unrolled units make single C++ files that take gcc many minutes at -Os
    "--output-split", "4000",
    "--output-split-cfuncs", "400",
]
# The top-level tests run for minutes and are compiled at -O1. A unit testbench runs for
# seconds, and at -O0 its build, which the mutants repeat, takes about a third less processor
# time.
TOP_OPTIMIZATION = ["-CFLAGS", "-O1"]
UNIT_OPTIMIZATION = ["-CFLAGS", "-O0"]
# set by --verilator-flags, for example the coverage build
EXTRA_FLAGS = []
# process groups of the builds and runs in progress
RUNNING = set()


@dataclass
class Bench:
    name: str
    top: str
    command_file: Path
    generator: Path
    build_dir: Path
    error: str = ""
    generator_options: list = field(default_factory=list)
    verilator_options: list = field(default_factory=list)
    seconds: float = 0.0


@dataclass
class Test:
    ident: str
    bench: Bench
    plusargs: list
    run_dir: Path
    status: str = "not run"
    reason: str = ""
    seconds: float = 0.0
    known: str = ""


@dataclass
class Plan:
    benches: dict = field(default_factory=dict)
    tests: list = field(default_factory=list)
    notes: list = field(default_factory=list)


def discover():
    plan = Plan()
    # tb.f is the unit's own testbench, tb_<variant>.f builds it again, for example at reduced size
    for command_file in sorted((ROOT / "dv" / "unit").glob("*/tb*.f")):
        name = command_file.parent.name
        variant = command_file.stem[2:]
        if variant and not variant.startswith("_"):
            continue
        # one object file per C++ file, so that a mutant build finds every file it did not change
        # in the compiler cache
        bench = Bench(f"tb_{name}{variant}", f"tb_{name}", command_file, command_file.parent / "gen.sh",
                      OUT / "bin" / f"tb_{name}{variant}",
                      verilator_options=["--output-groups", "0", *UNIT_OPTIMIZATION])
        plan.benches[bench.name] = bench
        plan.tests.append(Test(f"unit/{name}{variant}", bench, [], OUT / "unit" / f"{name}{variant}"))

    bench = Bench("model", "", None, ROOT / "dv" / "model", OUT / "bin" / "model")
    for name, script in MODEL_CHECKS:
        plan.benches[bench.name] = bench
        plan.tests.append(Test(f"model/{name}", bench, [script], OUT / "model" / name))

    for prefix, bench_name, command_file, list_name, options in TOP_BUILDS:
        test_list = TOP_DIR / list_name
        if not test_list.is_file():
            plan.notes.append(f"no {prefix} tests: {test_list.relative_to(ROOT)} does not exist")
            continue
        names = []
        for number, line in enumerate(test_list.read_text().splitlines(), 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            if not NAME.match(text):
                raise SystemExit(f"error: {test_list.relative_to(ROOT)}:{number}: "
                                 f"bad test name '{line}'")
            if text in names:
                raise SystemExit(f"error: {test_list.relative_to(ROOT)}:{number}: "
                                 f"'{text}' listed twice")
            names.append(text)
        if names:
            bench = Bench(bench_name, "tb_l1calo", TOP_DIR / command_file, TOP_DIR / "gen.sh",
                          OUT / "bin" / bench_name, generator_options=list(options),
                          verilator_options=list(TOP_OPTIMIZATION))
            plan.benches[bench.name] = bench
            for name in names:
                plan.tests.append(Test(f"{prefix}/{name}", bench, [f"+test={name}"],
                                       OUT / prefix / name))
    return plan


def shown(path):
    """A path relative to the repository when it lies inside, else absolute."""
    try:
        return path.relative_to(ROOT)
    except ValueError:
        return path


def read_known_failures():
    known = {}
    if not KNOWN_FAILURES.is_file():
        return known
    for number, line in enumerate(KNOWN_FAILURES.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        ident, _, reason = line.partition("#")
        ident, reason = ident.strip(), reason.strip()
        if not ident or " " in ident or not reason:
            raise SystemExit(f"error: {KNOWN_FAILURES.relative_to(ROOT)}:{number}: "
                             f"expected '<test id>  # reason', got '{line}'")
        known[ident] = reason
    return known


def select(tests, patterns):
    chosen = []
    for pattern in patterns:
        hits = [test for test in tests
                if fnmatch.fnmatchcase(test.ident, pattern)
                or fnmatch.fnmatchcase(test.ident.split("/", 1)[1], pattern)]
        if not hits:
            raise SystemExit(f"error: no test matches '{pattern}'")
        chosen += [test for test in hits if test not in chosen]
    return chosen


def run_logged(command, log, cwd, timeout, env=None):
    """Run a command into a log file, return (exit code or None on time-out, seconds)."""
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=env, start_new_session=True)
        RUNNING.add(process.pid)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            code = None
        finally:
            RUNNING.discard(process.pid)
    return code, time.monotonic() - start


def stop(number, _frame):
    # builds and runs have sessions of their own, so an interrupt must end them here
    for pid in list(RUNNING):
        try:
            os.killpg(pid, 9)
        except ProcessLookupError:
            pass
    raise SystemExit(f"error: stopped by signal {number}")


def compiler_cache():
    """Environment for the Verilator build, with ccache in front of the compiler when installed."""
    env = dict(os.environ)
    if "OBJCACHE" in env or not shutil.which("ccache"):
        return env
    # paths are made relative to the repository so that mutant copies share the entries
    env["OBJCACHE"] = "ccache"
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    env.setdefault("CCACHE_BASEDIR", str(ROOT))
    env.setdefault("CCACHE_NOHASHDIR", "1")
    return env


def build(bench, jobs, timeout):
    if bench.command_file is None:
        return bench
    if not bench.command_file.is_file():
        bench.error = f"{bench.command_file.relative_to(ROOT)} does not exist"
        return bench
    listing = subprocess.run([sys.executable, str(ROOT / "scripts" / "filelist.py"),
                              str(bench.command_file.relative_to(ROOT))],
                             cwd=ROOT, capture_output=True, text=True)
    if listing.returncode != 0:
        bench.error = listing.stderr.strip().splitlines()[0]
        return bench
    # the object folder is kept so that a rebuild only compiles what changed
    bench.build_dir.mkdir(parents=True, exist_ok=True)
    binary = bench.build_dir / "obj" / f"V{bench.top}"
    binary.unlink(missing_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, *bench.verilator_options, *EXTRA_FLAGS,
               "-f", str(bench.command_file.relative_to(ROOT)),
               "--top-module", bench.top,
               "--Mdir", str(bench.build_dir / "obj"),
               "--build-jobs", str(jobs)]
    log = bench.build_dir / "build.log"
    code, bench.seconds = run_logged(command, log, ROOT, timeout, compiler_cache())
    if code is None:
        bench.error = f"build time-out after {timeout} s"
    elif code != 0 or not binary.is_file():
        bench.error = f"build failed, see {shown(log)}"
    return bench


def verdict(code, log):
    if code is None:
        return "time-out"
    if code < 0:
        return f"crash (signal {-code})"
    text = log.read_text(errors="replace")
    if "TEST FAILED" in text:
        return "TEST FAILED"
    if re.search(r"^%(Error|Fatal)", text, re.M):
        return "simulator error"
    if code != 0:
        return f"exit code {code}"
    if not re.search(r"^TEST PASSED", text, re.M):
        return "no TEST PASSED line"
    return ""


def run(test, seed, timeout):
    bench = test.bench
    if bench.error:
        test.status, test.reason = "FAIL", bench.error
        return test
    shutil.rmtree(test.run_dir, ignore_errors=True)
    test.run_dir.mkdir(parents=True)
    plusargs = list(test.plusargs)
    start = time.monotonic()

    if bench.generator.is_file():
        case_dir = test.run_dir / "cases"
        case_dir.mkdir()
        env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))
        name = test.ident.split("/", 1)[1]
        code, _ = run_logged(["bash", str(bench.generator.relative_to(ROOT)), name, str(case_dir),
                              *bench.generator_options],
                             test.run_dir / "gen.log", ROOT, timeout, env)
        if code != 0:
            test.status = "FAIL"
            test.reason = "generator time-out" if code is None else f"generator exit code {code}"
            test.seconds = time.monotonic() - start
            return test
        plusargs.append(f"+casedir={case_dir}")

    command = [str(bench.build_dir / "obj" / f"V{bench.top}"),
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs]
    env = None
    if bench.command_file is None:
        command = [sys.executable, str(ROOT / plusargs[0])]
        env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))
    (test.run_dir / "command").write_text(" ".join(command) + "\n")
    log = test.run_dir / "run.log"
    code, _ = run_logged(command, log, test.run_dir, timeout, env)
    test.seconds = time.monotonic() - start
    test.reason = verdict(code, log)
    test.status = "FAIL" if test.reason else "PASS"
    return test


def remove_build(bench, tests):
    """Delete the object folder of a testbench whose tests all passed, to save disk space."""
    if bench.error or any(test.status != "PASS" for test in tests if test.bench is bench):
        return
    shutil.rmtree(bench.build_dir / "obj", ignore_errors=True)


def previous_build_times():
    """Build times of the last run in this folder, top-level benches first when there is none."""
    times = defaultdict(float)
    for prefix, bench_name, *_ in TOP_BUILDS:
        times[bench_name] = 1e6
    record = OUT / "builds.tsv"
    if record.is_file():
        for line in record.read_text().splitlines()[1:]:
            fields = line.split("\t")
            if len(fields) >= 2 and re.fullmatch(r"[0-9.]+", fields[1]):
                times[fields[0]] = float(fields[1])
    return times


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", default="", help="test ids or names, wildcards allowed")
    parser.add_argument("--jobs", type=int, default=min(os.cpu_count() or 1, 4))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build-timeout", type=int, default=900)
    parser.add_argument("--run-timeout", type=int, default=300)
    parser.add_argument("--verilator-flags", default="",
                        help="extra Verilator options and files, read before the command file")
    parser.add_argument("--remove-passed-builds", action="store_true",
                        help="delete the Verilator output of a testbench once every one of its "
                             "tests has passed, build.log is kept")
    args = parser.parse_args()
    EXTRA_FLAGS.extend(shlex.split(args.verilator_flags))
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    if args.seed == 0:
        raise SystemExit("error: seed 0 asks Verilator for a random seed, give a fixed one")

    jobs = max(1, args.jobs)
    OUT.mkdir(parents=True, exist_ok=True)
    expected = previous_build_times()
    for stale in ("summary.txt", "passed_units.txt", "results.tsv", "builds.tsv"):
        (OUT / stale).unlink(missing_ok=True)
    known = read_known_failures()
    plan = discover()
    tests = select(plan.tests, args.tests.split()) if args.tests.split() else plan.tests
    for note in plan.notes:
        print(note)
    if not tests:
        print("error: no tests found")
        print("test: 0 passed, 0 failed")
        return 1
    for ident in known:
        if ident not in {test.ident for test in plan.tests}:
            print(f"note: {ident} is listed in {KNOWN_FAILURES.relative_to(ROOT)} but no such test exists")
    for test in tests:
        test.known = known.get(test.ident, "")

    benches = {}
    for test in tests:
        benches.setdefault(test.bench.name, test.bench)
    print(f"building {len(benches)} testbenches, running {len(tests)} tests, "
          f"{jobs} at once, seed {args.seed}")

    # each testbench is built once, the longest builds start first, and a ready test goes ahead
    # of the builds still waiting
    waiting_builds = sorted(benches.values(), key=lambda bench: -expected[bench.name])
    waiting_runs = []
    left = defaultdict(int)
    for test in tests:
        left[test.bench.name] += 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        pending = set()
        while pending or waiting_builds or waiting_runs:
            while len(pending) < jobs and (waiting_runs or waiting_builds):
                if waiting_runs:
                    pending.add(pool.submit(run, waiting_runs.pop(0), args.seed, args.run_timeout))
                else:
                    pending.add(pool.submit(build, waiting_builds.pop(0), min(jobs, 4),
                                            args.build_timeout))
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                result = future.result()
                if isinstance(result, Bench):
                    if result.error:
                        print(f"build {result.name}: {result.error}")
                    else:
                        print(f"built {result.name} ({result.seconds:.1f} s)", flush=True)
                    waiting_runs += [test for test in tests if test.bench is result]
                else:
                    line = f"{result.status} {result.ident} ({result.seconds:.1f} s)"
                    if result.reason:
                        line += f": {result.reason}"
                    if result.known:
                        line += " [known failure]" if result.status == "FAIL" else " [listed as known failure]"
                    print(line, flush=True)
                    left[result.bench.name] -= 1
                    if args.remove_passed_builds and left[result.bench.name] == 0:
                        remove_build(result.bench, tests)

    passed = [test for test in tests if test.status == "PASS"]
    failed = [test for test in tests if test.status != "PASS"]
    unexpected = [test for test in failed if not test.known]
    known_failed = [test for test in failed if test.known]
    trimmable = [test for test in passed if test.known]

    with open(OUT / "results.tsv", "w") as handle:
        handle.write("test\tstatus\tseconds\treason\tknown failure\n")
        for test in tests:
            handle.write(f"{test.ident}\t{test.status}\t{test.seconds:.1f}\t{test.reason}\t{test.known}\n")
    with open(OUT / "builds.tsv", "w") as handle:
        handle.write("testbench\tseconds\terror\n")
        for bench in benches.values():
            handle.write(f"{bench.name}\t{bench.seconds:.1f}\t{bench.error}\n")
    (OUT / "passed_units.txt").write_text(
        "".join(f"{test.ident.split('/', 1)[1]}\n" for test in passed
                if test.ident.startswith("unit/") and not test.known))

    print()
    for test in known_failed:
        print(f"known failure {test.ident}: {test.reason} (listed: {test.known})")
    for test in trimmable:
        print(f"passed but listed as known failure, remove it from the list: {test.ident}")
    for test in unexpected:
        where = "" if test.bench.error else f", logs in {shown(test.run_dir)}"
        print(f"failure {test.ident}: {test.reason}{where}")
    summary = f"test: {len(passed)} passed, {len(failed)} failed"
    (OUT / "summary.txt").write_text(summary + "\n")
    print(summary)
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
