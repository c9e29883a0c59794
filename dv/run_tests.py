#!/usr/bin/env python3
"""Compile each testbench once, run its tests by plusarg and print one summary line."""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TOP_MODULES = {"top": "tb_nrc_rdc1"}
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-j", "0", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Irtl/include",
]


def suites():
    found = []
    tops = [ROOT / "dv/top/tests.txt", ROOT / "dv/top4/tests.txt"]
    for tests in sorted(ROOT.glob("dv/unit/*/tests.txt")) + tops:
        if tests.exists() and (tests.parent / "tb.f").exists():
            found.append(tests.parent)
    return found


def read_tests(suite_dir):
    tests = []
    for line in (suite_dir / "tests.txt").read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            name, *plusargs = line.split()
            tests.append((name, plusargs))
    names = [name for name, _ in tests]
    labelled = []
    for name, plusargs in tests:
        label = name
        if names.count(name) > 1:
            extras = [arg.lstrip("+").replace("=", "-") for arg in plusargs]
            label = "_".join([name, *extras])
        labelled.append((name, label, plusargs))
    return labelled


def read_known_failures():
    known = {}
    path = ROOT / "dv/known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def compile_suite(suite_dir, build_root, extra_flags):
    name = suite_dir.name
    obj_dir = build_root / name
    obj_dir.mkdir(parents=True, exist_ok=True)
    top = TOP_MODULES.get(name, f"tb_{name}")
    command = ["verilator", *VERILATOR_FLAGS, *extra_flags,
               "-CFLAGS", f"-I{ROOT / 'sw/include'} -I{suite_dir}",
               "--top-module", top, "-f", str(suite_dir.relative_to(ROOT) / "tb.f"),
               "-Mdir", str(obj_dir), "-o", "sim"]
    log = obj_dir / "compile.log"
    with log.open("w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return name, result.returncode == 0, obj_dir / "sim", log


def run_test(suite, binary, test, label, plusargs, timeout, build_root, coverage=False):
    seed = zlib.crc32(f"{suite}/{label}".encode()) % 100000 + 1
    for arg in plusargs:
        if arg.startswith("+seed="):
            seed = int(arg.split("=", 1)[1])
    run_dir = build_root / suite / "runs" / label
    run_dir.mkdir(parents=True, exist_ok=True)
    command = [str(binary), f"+test={test}", f"+seed={seed}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
               f"+root={ROOT}", f"+rundir={run_dir}", *plusargs]
    if coverage:
        (run_dir / "coverage.dat").unlink(missing_ok=True)
        command.append(f"+verilator+coverage+file+{run_dir / 'coverage.dat'}")
    log = run_dir / "sim.log"
    start = time.time()
    try:
        with log.open("w") as handle:
            result = subprocess.run(command, cwd=run_dir, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        text = log.read_text(errors="replace")
        passed = result.returncode == 0 and "TEST PASSED" in text
        detail = "" if passed else f"exit {result.returncode}, see {log}"
    except subprocess.TimeoutExpired:
        passed, detail = False, f"wall-clock limit of {timeout} s, see {log}"
    return f"{suite}/{label}", passed, detail, time.time() - start


def run_pytest(build_root):
    results = []
    test_dir = ROOT / "dv/model/tests"
    if not test_dir.exists():
        return results
    report = build_root / "pytest.xml"
    build_root.mkdir(parents=True, exist_ok=True)
    subprocess.run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                    f"--junitxml={report}", str(test_dir)], cwd=ROOT)
    if not report.exists():
        return [("model/pytest", False, "pytest wrote no report", 0.0)]
    for case in ElementTree.parse(report).getroot().iter("testcase"):
        name = f"model/{case.get('name')}"
        bad = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        detail = "skipped by pytest" if skipped else ("" if not bad else "see pytest output")
        results.append((name, not bad and not skipped, detail, float(case.get("time", 0))))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--suite", action="append", help="run only these suites")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--no-pytest", action="store_true")
    parser.add_argument("--verilator-flag", action="append", default=[])
    parser.add_argument("--coverage", action="store_true", help="write coverage.dat per test")
    parser.add_argument("--jobs", type=int, help="build one suite at a time and run this many tests")
    args = parser.parse_args()

    build_root = (ROOT / args.build).resolve()
    known = read_known_failures()
    selected = [s for s in suites() if not args.suite or s.name in args.suite]
    results = []

    compiled = {}
    flags = args.verilator_flag + (["-j", str(args.jobs)] if args.jobs else [])
    with concurrent.futures.ThreadPoolExecutor(max_workers=1 if args.jobs else 3) as pool:
        builds = [pool.submit(compile_suite, suite_dir, build_root, flags)
                  for suite_dir in selected]
        for build in builds:
            name, ok, binary, log = build.result()
            compiled[name] = (ok, binary, log)
            print(f"{'built' if ok else 'BUILD FAILED'} {name}" + ("" if ok else f" ({log})"),
                  flush=True)

    jobs = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs or os.cpu_count() or 2) as pool:
        for suite_dir in selected:
            ok, binary, log = compiled[suite_dir.name]
            for test, label, plusargs in read_tests(suite_dir):
                if not ok:
                    results.append((f"{suite_dir.name}/{label}", False, f"build failed, see {log}", 0.0))
                    continue
                jobs.append(pool.submit(run_test, suite_dir.name, binary, test, label, plusargs,
                                        args.timeout, build_root, args.coverage))
        for job in jobs:
            results.append(job.result())

    if not args.no_pytest and not args.suite:
        results.extend(run_pytest(build_root))

    passed = failed = 0
    expected_failures = []
    for name, ok, detail, seconds in sorted(results):
        if ok:
            passed += 1
            note = "  (listed as a known failure, now passes)" if name in known else ""
            print(f"PASS  {name}  {seconds:.1f} s{note}")
        elif name in known:
            expected_failures.append(name)
            print(f"KNOWN {name}  {known[name]}  [{detail}]")
        else:
            failed += 1
            print(f"FAIL  {name}  {detail}")
    if expected_failures:
        print(f"known failures, listed in doc/known_issues.rst: {len(expected_failures)}")
    if passed + failed + len(expected_failures) == 0:
        print("no test ran")
        return 1
    print(f"tests: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
