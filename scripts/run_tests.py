#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path
from types import SimpleNamespace

ROOT = Path(__file__).absolute().parent.parent
OUT = Path(os.environ.get("TEST_OUT", ROOT / "build" / "test")).resolve()
MODEL_CHECKS = {"regs": "dv/model/tests/check_regs.py", "selftest": "dv/model/ilmodel/selftest.py"}
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "--x-assign", "unique",
             "--x-initial", "unique", "--timescale", "1ns/1ps", "-Wno-fatal",
             # large unrolled units make single C++ files that take gcc many minutes
             "--output-split", "4000", "--output-split-cfuncs", "400"]
EXTRA_FLAGS = []
RUNNING = set()


def run_logged(command, log, cwd, timeout, env=None):
    """Return the exit code, or None after a time-out, and the seconds taken."""
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, env=env, start_new_session=True)
        RUNNING.add(process.pid)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # SIGTERM first, so that a test runner can stop the builds it started
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=60)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
            code = None
        RUNNING.discard(process.pid)
    return code, time.monotonic() - start


def stop(number, _frame):
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    raise SystemExit(f"error: stopped by signal {number}")


def discover():
    tests = []

    def add(ident, bench, plusargs):
        tests.append(SimpleNamespace(ident=ident, name=ident.split("/", 1)[1], bench=bench,
                                     plusargs=plusargs, directory=OUT / ident, status="not run",
                                     reason="", seconds=0.0, known=""))

    def new_bench(name, top, command_file, options, generator_options=()):
        return SimpleNamespace(name=name, top=top, command_file=command_file, options=options,
                               generator_options=list(generator_options),
                               directory=OUT / "bin" / name, error="", seconds=0.0)

    # tb_<variant>.f builds the unit testbench again, for example at reduced size. One object
    # file per C++ file lets a mutant build find every file it does not change in the cache,
    # and -O0 takes about a third less processor time for benches that run for seconds.
    for command_file in sorted(ROOT.glob("dv/unit/*/tb*.f")):
        unit, variant = command_file.parent.name, command_file.stem[2:]
        if not variant or variant.startswith("_"):
            add(f"unit/{unit}{variant}", new_bench(f"tb_{unit}{variant}", f"tb_{unit}", command_file,
                                                   ["--output-groups", "0", "-CFLAGS", "-O0"]), [])

    model = new_bench("model", "", None, [])
    for name, script in MODEL_CHECKS.items():
        add(f"model/{name}", model, [script])

    for prefix, name, command_file, test_list, options in (
            ("top", "tb_l1calo", "tb.f", "tests.list", []),
            ("top_reduced", "tb_l1calo_reduced", "tb_reduced.f", "tests_reduced.list",
             ["--geometry", "reduced"])):
        bench = new_bench(name, "tb_l1calo", ROOT / "dv/tb" / command_file, ["-CFLAGS", "-O1"], options)
        names = []
        for number, line in enumerate((ROOT / "dv/tb" / test_list).read_text().splitlines(), 1):
            text = line.split("#", 1)[0].strip()
            if text and (not re.fullmatch(r"\w+", text) or text in names):
                raise SystemExit(f"error: dv/tb/{test_list}:{number}: bad or repeated test name '{line}'")
            if text:
                names.append(text)
                add(f"{prefix}/{text}", bench, [f"+test={text}"])
    return tests


def read_known_failures():
    known = {}
    for number, line in enumerate((ROOT / "dv" / "known_failures.txt").read_text().splitlines(), 1):
        ident, _, reason = (part.strip() for part in line.partition("#"))
        if ident and (" " in ident or not reason):
            raise SystemExit(f"error: dv/known_failures.txt:{number}: expected '<test id>  # reason', "
                             f"got '{line}'")
        if ident:
            known[ident] = reason
    return known


def build(bench, jobs, timeout, env):
    if bench.command_file is None:
        return bench
    # the object folder stays, so that a rebuild compiles only what changed
    binary = bench.directory / "obj" / f"V{bench.top}"
    bench.directory.mkdir(parents=True, exist_ok=True)
    binary.unlink(missing_ok=True)
    log = bench.directory / "build.log"
    command = [*VERILATOR, *bench.options, *EXTRA_FLAGS, "-f", str(bench.command_file.relative_to(ROOT)),
               "--top-module", bench.top, "--Mdir", str(binary.parent), "--build-jobs", str(jobs)]
    code, bench.seconds = run_logged(command, log, ROOT, timeout, env)
    if code is None:
        bench.error = f"build time-out after {timeout} s"
    elif code or not binary.is_file():
        bench.error = f"build failed, see {os.path.relpath(log, ROOT)}"
    return bench


def run(test, seed, timeout):
    bench, start = test.bench, time.monotonic()
    if bench.error:
        test.status, test.reason = "FAIL", bench.error
        return test
    shutil.rmtree(test.directory, ignore_errors=True)
    test.directory.mkdir(parents=True)
    env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))
    command = [sys.executable, str(ROOT / test.plusargs[0])] if not bench.command_file else [
        str(bench.directory / "obj" / f"V{bench.top}"), "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}", *test.plusargs]

    # gen.sh beside the command file writes the cases of the test from the model
    generator = bench.command_file and bench.command_file.parent / "gen.sh"
    if generator and generator.is_file():
        cases = test.directory / "cases"
        cases.mkdir()
        command.append(f"+casedir={cases}")
        code, _ = run_logged(["bash", str(generator.relative_to(ROOT)), test.name, str(cases),
                              *bench.generator_options], test.directory / "gen.log", ROOT, timeout, env)
        if code != 0:
            test.status = "FAIL"
            test.reason = "generator time-out" if code is None else f"generator exit code {code}"
            test.seconds = time.monotonic() - start
            return test

    (test.directory / "command").write_text(" ".join(command) + "\n")
    code, _ = run_logged(command, test.directory / "run.log", test.directory, timeout, env)
    text = (test.directory / "run.log").read_text(errors="replace")
    test.seconds = time.monotonic() - start
    test.reason = ("time-out" if code is None else
                   f"crash (signal {-code})" if code < 0 else
                   "TEST FAILED" if "TEST FAILED" in text else
                   "simulator error" if re.search(r"^%(Error|Fatal)", text, re.M) else
                   f"exit code {code}" if code else
                   "" if re.search(r"^TEST PASSED", text, re.M) else "no TEST PASSED line")
    test.status = "FAIL" if test.reason else "PASS"
    return test


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", default="", help="test ids or names, wildcards allowed")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build-timeout", type=int, default=900)
    parser.add_argument("--run-timeout", type=int, default=300)
    parser.add_argument("--verilator-flags", default="", help="read before the command file")
    parser.add_argument("--remove-passed-builds", action="store_true")
    args = parser.parse_args()
    EXTRA_FLAGS.extend(shlex.split(args.verilator_flags))
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    if args.seed == 0:
        raise SystemExit("error: seed 0 asks Verilator for a random seed, give a fixed one")
    jobs = max(1, args.jobs)
    OUT.mkdir(parents=True, exist_ok=True)
    for stale in ("summary.txt", "passed_units.txt", "results.tsv"):
        (OUT / stale).unlink(missing_ok=True)

    # ccache with paths relative to the repository, so that the mutant copies share the entries
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_NOHASHDIR="1", CCACHE_BASEDIR=str(ROOT))
        env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))

    # selection and known failures
    everything, tests = discover(), []
    for pattern in args.tests.split():
        hits = [test for test in everything
                if fnmatch.fnmatchcase(test.ident, pattern) or fnmatch.fnmatchcase(test.name, pattern)]
        if not hits:
            raise SystemExit(f"error: no test matches '{pattern}'")
        tests += [test for test in hits if test not in tests]
    tests = tests or everything
    known = read_known_failures()
    for ident in sorted(set(known) - {test.ident for test in everything}):
        print(f"note: {ident} is listed in dv/known_failures.txt but no such test exists")
    for test in tests:
        test.known = known.get(test.ident, "")
    # top-level builds first, they take longest
    builds = list({test.bench.name: test.bench for test in tests}.values())
    builds.sort(key=lambda bench: not bench.name.startswith("tb_l1calo"))
    print(f"building {len(builds)} testbenches, running {len(tests)} tests, {jobs} at once, seed {args.seed}")

    # a test that is ready goes ahead of the builds still waiting
    ready, pending = [], set()
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        while pending or builds or ready:
            while len(pending) < jobs and (ready or builds):
                pending.add(pool.submit(run, ready.pop(0), args.seed, args.run_timeout) if ready else
                            pool.submit(build, builds.pop(0), min(jobs, 4), args.build_timeout, env))
            done, pending = wait(pending, return_when=FIRST_COMPLETED)
            for result in (future.result() for future in done):
                if not hasattr(result, "ident"):
                    print(f"build {result.name}: {result.error}" if result.error
                          else f"built {result.name} ({result.seconds:.1f} s)", flush=True)
                    ready += [test for test in tests if test.bench is result]
                    continue
                tag = " [known failure]" if result.status != "PASS" else " [listed as known failure]"
                print(f"{result.status} {result.ident} ({result.seconds:.1f} s)"
                      + (f": {result.reason}" if result.reason else "") + (tag if result.known else ""), flush=True)
                # the object folders are the disk peak of make ci, the mutants need only the cache
                if args.remove_passed_builds and all(test.status == "PASS" for test in tests
                                                     if test.bench is result.bench):
                    shutil.rmtree(result.bench.directory / "obj", ignore_errors=True)

    # results
    with open(OUT / "results.tsv", "w") as handle:
        handle.write("test\tstatus\tseconds\treason\tknown failure\n")
        for test in tests:
            handle.write(f"{test.ident}\t{test.status}\t{test.seconds:.1f}\t{test.reason}\t{test.known}\n")
    passed = [test for test in tests if test.status == "PASS"]
    (OUT / "passed_units.txt").write_text("".join(f"{test.name}\n" for test in passed
                                                  if test.ident.startswith("unit/") and not test.known))
    print()
    for test in tests:
        if test.known and test.status != "PASS":
            print(f"known failure {test.ident}: {test.reason} (listed: {test.known})")
        elif test.known:
            print(f"passed but listed as known failure, remove it from the list: {test.ident}")
        elif test.status != "PASS":
            where = "" if test.bench.error else f", logs in {os.path.relpath(test.directory, ROOT)}"
            print(f"failure {test.ident}: {test.reason}{where}")
    summary = f"test: {len(passed)} passed, {len(tests) - len(passed)} failed"
    (OUT / "summary.txt").write_text(summary + "\n")
    print(summary)
    return 1 if any(test.status != "PASS" and not test.known for test in tests) else 0


if __name__ == "__main__":
    sys.exit(main())
