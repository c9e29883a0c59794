#!/usr/bin/env python3
"""Compile each testbench once, run its tests by plusarg and print one summary line."""

import argparse
import concurrent.futures
import heapq
import os
import resource
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TOP_MODULES = {"top": "tb_nrc_rdc1", "xtc_taps3": "tb_xtc", "xtc_taps7": "tb_xtc"}
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Irtl/include",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
FAST_BUILD_FLAGS = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]
LARGE_SOURCE = 8 << 20
STOP_HOOK = "dv/coverage/write_on_stop.cpp"
INVENTORY = "inventory"

# Verilator's gate pass takes 440 of the 460 CPU seconds of the top-level verilation, on the one
# initial block that holds every test, and the tests run no slower without it
TOP_LEVEL = ("top", "top4")
TOP_LEVEL_FLAGS = ["-fno-gate"]


def limit_cpu(process, seconds):
    """Stops a process and each of its later children at a CPU time, never at a wall time,
    because a loaded machine stretches the wall time of a test but not its CPU time."""
    try:
        resource.prlimit(process.pid, resource.RLIMIT_CPU, (seconds, seconds + 10))
    except ProcessLookupError:
        pass


def cores():
    return len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count() or 2


def suites(root=ROOT):
    found = []
    tops = [root / "dv/top/tests.txt", root / "dv/top4/tests.txt"]
    for tests in sorted(root.glob("dv/unit/*/tests.txt")) + tops:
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


def verilate(command, obj_dir, prefix, jobs, make_flags, handle, root=ROOT, prepare=None):
    if subprocess.run(command, cwd=root, stdout=handle, stderr=subprocess.STDOUT).returncode:
        return False
    if prepare:
        prepare(obj_dir)

    # compile a source past LARGE_SOURCE like the run-once code, without optimization. Verilator
    # cannot split a coroutine, and g++ takes 25 minutes to optimize the 20 MB initial block
    # that holds every top-level test.
    rules = []
    for source in sorted(obj_dir.glob(f"{prefix}*.cpp")):
        if source.stat().st_size > LARGE_SOURCE and not source.stem.endswith("__Slow"):
            target = f"{source.stem}.o"
            rules += [f"{target}: $(VK_PCH_H).slow.gch",
                      f"{target}: private OPT_FAST := $(OPT_SLOW)",
                      f"{target}: private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)"]
    (obj_dir / "large_sources.mk").write_text("".join(rule + "\n" for rule in rules))

    command = ["make", "-C", str(obj_dir), "-f", f"{prefix}.mk", "-f", "large_sources.mk",
               "-j", str(jobs), *make_flags]
    return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode == 0


def compile_suite(suite_dir, build_root, extra_flags, jobs, root=ROOT, make_flags=(), prepare=None):
    name = suite_dir.name
    obj_dir = build_root / name
    obj_dir.mkdir(parents=True, exist_ok=True)
    top = TOP_MODULES.get(name, f"tb_{name}")
    if name in TOP_LEVEL:
        extra_flags = [*TOP_LEVEL_FLAGS, *extra_flags]
    command = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs), *extra_flags,
               "-CFLAGS", f"-DVL_USER_STOP -I{root / 'sw/include'} -I{suite_dir}",
               "--top-module", top, "-f", str(suite_dir.relative_to(root) / "tb.f"), STOP_HOOK,
               "-Mdir", str(obj_dir), "-o", "sim"]
    log = obj_dir / "compile.log"
    start = time.time()
    with log.open("w") as handle:
        ok = verilate(command, obj_dir, f"V{top}", jobs, make_flags, handle, root, prepare)
    return name, ok, obj_dir / "sim", log, time.time() - start


def rtl_sources(root=ROOT):
    listed = subprocess.run(["git", "ls-files", "rtl/*.sv"], cwd=root, capture_output=True,
                            text=True, check=True).stdout.split()
    packages = [path for path in listed if path.startswith("rtl/pkg/")]
    packages += [path for path in listed if path.endswith("_pkg.sv") and path not in packages]
    return packages + [path for path in listed if not path.endswith("_pkg.sv")]


def build_inventory(build_root, jobs):
    # every module of the RTL as a top, run for no cycle, so code that no testbench reaches
    # still appears in the merged data with zero counts
    obj_dir = build_root / INVENTORY
    obj_dir.mkdir(parents=True, exist_ok=True)
    log = obj_dir / "compile.log"
    start = time.time()
    command = ["verilator", "--cc", "--exe", "--main", "--timing", *COVERAGE_FLAGS, "-Wno-fatal",
               "-Wno-MULTITOP", "-j", str(jobs), "-Irtl/include", *rtl_sources(),
               "--prefix", "Vinventory", "-Mdir", str(obj_dir), "-o", "sim"]
    with log.open("w") as handle:
        ok = verilate(command, obj_dir, "Vinventory", jobs, FAST_BUILD_FLAGS, handle)
        if ok:
            data = obj_dir / "coverage.dat"
            data.unlink(missing_ok=True)
            ok = subprocess.run([str(obj_dir / "sim"), f"+verilator+coverage+file+{data}"],
                                cwd=obj_dir, stdout=handle, stderr=subprocess.STDOUT).returncode == 0
            ok = ok and data.exists()
    return INVENTORY, ok, None, log, time.time() - start


def run_test(suite, binary, test, label, plusargs, timeout, build_root, coverage=True, root=ROOT):
    seed = zlib.crc32(f"{suite}/{label}".encode()) % 100000 + 1
    for arg in plusargs:
        if arg.startswith("+seed="):
            seed = int(arg.split("=", 1)[1])
    run_dir = build_root / suite / "runs" / label
    run_dir.mkdir(parents=True, exist_ok=True)
    command = [str(binary), f"+test={test}", f"+seed={seed}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
               f"+root={root}", f"+rundir={run_dir}", *plusargs]
    data = run_dir / "coverage.dat"
    data.unlink(missing_ok=True)
    if coverage:
        command.append(f"+verilator+coverage+file+{data}")
    log = run_dir / "sim.log"
    start = time.time()
    with log.open("w") as handle:
        process = subprocess.Popen(command, cwd=run_dir, stdout=handle, stderr=subprocess.STDOUT)
        limit_cpu(process, timeout)
        process.wait()
    text = log.read_text(errors="replace")
    passed = process.returncode == 0 and "TEST PASSED" in text
    detail = "" if passed else f"exit {process.returncode}, see {log}"
    if process.returncode == -signal.SIGXCPU:
        detail = f"CPU-time limit of {timeout} s, see {log}"
    return f"{suite}/{label}", passed, detail, time.time() - start


def start_rank(suite, plusargs, order):
    """Tests start by this key, top-level suites first and then the largest cycle limit, because
    a long test started last sets the end of the run."""
    limit = 0
    for arg in plusargs:
        if arg.startswith("+max_cycles="):
            limit = int(arg.split("=", 1)[1])
    return (suite not in TOP_LEVEL, -limit, order)


class LongestFirst:
    """Every submitted task runs the pending test of the lowest rank when a runner is free."""

    def __init__(self, runners):
        self.runners = runners
        self.pending = []
        self.lock = threading.Lock()

    def submit(self, rank, *job):
        with self.lock:
            heapq.heappush(self.pending, (rank, job))
        return self.runners.submit(self.run_next)

    def run_next(self):
        with self.lock:
            _, job = heapq.heappop(self.pending)
        return run_test(*job)


def run_pytest(build_root):
    results = []
    test_dir = ROOT / "dv/model/tests"
    if not test_dir.exists():
        return results
    report = build_root / "pytest.xml"
    build_root.mkdir(parents=True, exist_ok=True)
    report.unlink(missing_ok=True)
    log = build_root / "pytest.log"
    with log.open("w") as handle:
        subprocess.run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                        f"--junitxml={report}", str(test_dir)], cwd=ROOT, stdout=handle,
                       stderr=subprocess.STDOUT)
    print(log.read_text(errors="replace"), end="", flush=True)
    if not report.exists():
        return [("model/pytest", False, "pytest wrote no report", 0.0)]
    for case in ElementTree.parse(report).getroot().iter("testcase"):
        name = f"model/{case.get('name')}"
        bad = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        detail = "skipped by pytest" if skipped else ("" if not bad else f"see {log}")
        results.append((name, not bad and not skipped, detail, float(case.get("time", 0))))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--suite", action="append", help="run only these suites")
    parser.add_argument("--test", action="append", help="run only these tests (suite/label)")
    parser.add_argument("--timeout", type=int, default=3600,
                        help="CPU seconds of each process of a test")
    parser.add_argument("--no-pytest", action="store_true")
    parser.add_argument("--no-coverage", action="store_true",
                        help="build without coverage and with -O0 for a quick run")
    parser.add_argument("--verilator-flag", action="append", default=[])
    parser.add_argument("--jobs", type=int, default=cores(),
                        help="tests run at once, and compile jobs per build")
    args = parser.parse_args()

    build_root = (ROOT / args.build).resolve()
    known = read_known_failures()
    selected = [s for s in suites() if not args.suite or s.name in args.suite]
    if args.test:
        wanted = {test.split("/")[0] for test in args.test}
        selected = [s for s in selected if s.name in wanted]
    coverage = not args.no_coverage
    flags = args.verilator_flag + (COVERAGE_FLAGS if coverage else [])
    make_flags = [] if coverage else FAST_BUILD_FLAGS
    results = []

    # the state left by an earlier run must not be reported as this one's
    (build_root / "results.txt").unlink(missing_ok=True)
    build_root.mkdir(parents=True, exist_ok=True)

    # the model tests beside the builds
    models = concurrent.futures.ThreadPoolExecutor(max_workers=1)
    model_results = None
    if not args.no_pytest and not args.suite and not args.test:
        model_results = models.submit(run_pytest, build_root)

    # builds, largest first, each suite's tests as soon as its build is done
    ordered = sorted(selected, key=lambda s: s.name not in TOP_LEVEL)
    builders = concurrent.futures.ThreadPoolExecutor(max_workers=min(3, len(ordered) + 1))
    runners = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    queue = LongestFirst(runners)
    builds = [builders.submit(compile_suite, suite_dir, build_root, flags, args.jobs,
                              make_flags=make_flags)
              for suite_dir in ordered]
    if coverage and not args.suite and not args.test:
        builds.append(builders.submit(build_inventory, build_root, args.jobs))
    by_name = {suite_dir.name: suite_dir for suite_dir in ordered}
    jobs = []
    for build in concurrent.futures.as_completed(builds):
        name, ok, binary, log, seconds = build.result()
        print(f"{'built' if ok else 'BUILD FAILED'} {name} in {seconds:.0f} s"
              + ("" if ok else f" ({log})"), flush=True)
        if name == INVENTORY:
            if not ok:
                results.append(("coverage/inventory", False, f"see {log}", seconds))
            continue
        for test, label, plusargs in read_tests(by_name[name]):
            if args.test and f"{name}/{label}" not in args.test:
                continue
            if not ok:
                results.append((f"{name}/{label}", False, f"build failed, see {log}", 0.0))
                continue
            rank = start_rank(name, plusargs, len(jobs))
            jobs.append(queue.submit(rank, name, binary, test, label, plusargs, args.timeout,
                                     build_root, coverage))
    builders.shutdown()
    for job in jobs:
        results.append(job.result())
    runners.shutdown()

    if model_results:
        results.extend(model_results.result())
    models.shutdown()

    passed = failed = 0
    expected_failures = []
    lines = []
    for name, ok, detail, seconds in sorted(results):
        if ok:
            passed += 1
            note = "  (listed as a known failure, now passes)" if name in known else ""
            lines.append(f"PASS  {name}  {seconds:.1f} s{note}")
        elif name in known:
            expected_failures.append(name)
            lines.append(f"KNOWN {name}  {known[name]}  [{detail}]")
        else:
            failed += 1
            lines.append(f"FAIL  {name}  {detail}")
    if expected_failures:
        lines.append(f"known failures, listed in doc/known_issues.rst: {len(expected_failures)}")
    if passed + failed + len(expected_failures) == 0:
        print("no test ran")
        return 1
    lines.append(f"tests: {passed} passed, {failed} failed")
    print("\n".join(lines))

    # a later coverage report reads this to know which data belongs to the run
    if coverage:
        (build_root / "results.txt").write_text("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
