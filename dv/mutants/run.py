#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its catching test."""

import argparse
import concurrent.futures
import filecmp
import functools
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import (  # noqa: E402
    FAST_BUILD_FLAGS, compile_suite, cores, limit_cpu, read_known_failures, read_tests, run_test)

TABLE = ROOT / "dv/mutants/mutants.tsv"
COPIED = ["rtl", "dv", "sw"]

# one Verilator output file per object, so that an unchanged file keeps its object
SPLIT_FLAGS = ["--output-groups", "0"]


def read_table():
    rows = []
    header = None
    for line in TABLE.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if header is None:
            header = fields
            continue
        rows.append(dict(zip(header, fields + [""] * (len(header) - len(fields)))))
    return rows


def suite_dir(root, suite):
    return root / ("dv/" + suite if suite in ("top", "top4") else f"dv/unit/{suite}")


def find_line(lines, row):
    # lines move while the RTL is edited, so the row is found by its text; of several equal
    # lines the one nearest to the drawn line number is taken, and a tie is refused
    stated = int(row["line"]) - 1
    matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return None, "old text not found"
    distances = sorted(abs(index - stated) for index in matches)
    if len(distances) > 1 and distances[0] == distances[1]:
        return None, f"old text on {len(matches)} lines, none nearest to line {row['line']}"
    return min(matches, key=lambda index: abs(index - stated)), ""


def make_copy(target, row=None):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in COPIED:
        shutil.copytree(ROOT / name, target / name,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
    if row is None:
        return ""
    path = target / row["file"]
    if not path.exists():
        return "file not found"
    lines = path.read_text().splitlines(keepends=True)
    index, problem = find_line(lines, row)
    if problem:
        return problem
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return ""


def test_entry(root, name):
    suite, label = name.split("/", 1)
    directory = suite_dir(root, suite)
    if not (directory / "tests.txt").exists():
        return None
    for test, listed, plusargs in read_tests(directory):
        if listed == label:
            return test, plusargs
    return None


def reuse_objects(reference, obj_dir):
    # give the sources that came out identical the times of the unmutated build and copy its
    # objects in, so that make compiles only what the mutant changed. Verilator rewrites every
    # file, and nothing is reused when a header changed, because any object could then be stale.
    def same(path):
        old = reference / path.name
        return old.is_file() and filecmp.cmp(path, old, shallow=False)

    headers = sorted(obj_dir.glob("*.h"))
    if not headers or not all(same(header) for header in headers):
        return
    sources = [source for source in sorted(obj_dir.glob("*.cpp")) if same(source)]
    for path in headers + sources:
        old = (reference / path.name).stat()
        os.utime(path, ns=(old.st_atime_ns, old.st_mtime_ns))
    built = [reference / f"{source.stem}{suffix}" for source in sources for suffix in (".o", ".d")]
    built += sorted(reference.glob("*__pch.h.*"))
    for path in built:
        if path.is_file():
            shutil.copy2(path, obj_dir / path.name)


def wait_and_reuse(clean_built, reference, obj_dir):
    # the mutated copy is verilated before the unmutated build is done, and only its C++
    # compile waits for the objects to take over
    clean_built.wait()
    if (reference / "sim").exists():
        reuse_objects(reference, obj_dir)


def run_copy(name, copy, tests, timeout, build_jobs, row=None, clean_built=None, reference=None,
             test_jobs=1):
    # one build of the copy, then its catching tests
    start = time.time()
    try:
        problem = make_copy(copy, row)
        if problem:
            return name, {test: ("line gone", problem) for test in tests}, time.time() - start
        suite = next(iter(tests)).split("/")[0]
        prepare = None
        if reference:
            prepare = functools.partial(wait_and_reuse, clean_built, reference)
        _, ok, binary, log, _ = compile_suite(suite_dir(copy, suite), copy / "build", SPLIT_FLAGS,
                                              build_jobs, root=copy, make_flags=FAST_BUILD_FLAGS,
                                              prepare=prepare)
    finally:
        if clean_built and not reference:
            clean_built.set()
    if not ok:
        return name, {test: ("does not build", f"see {log}") for test in tests}, time.time() - start

    def outcome(test):
        entry = test_entry(copy, test)
        if entry is None:
            return "not run", "catching test is not in the test list"
        label = test.split("/", 1)[1]
        _, passed, detail, _ = run_test(suite, binary, entry[0], label, entry[1], timeout,
                                        copy / "build", coverage=False, root=copy)
        return verdict(passed, detail, copy / "build" / suite / "runs" / label / "sim.log")

    # the unmutated copy runs its catching tests side by side, because one after the other they
    # outlast the top-level mutants
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, test_jobs)) as runners:
        ordered = sorted(tests)
        outcomes = dict(zip(ordered, runners.map(outcome, ordered)))
    return name, outcomes, time.time() - start


def run_limited(command, cwd, log, timeout):
    # a proof and each of its solvers get a CPU-time limit, never a wall-clock one
    with log.open("w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT)
        limit_cpu(process, timeout)
        return process.wait()


def prove_equivalent(name, copy, module, jobs, row, timeout):
    # eqy against the unmutated RTL, for a row whose fault cannot change the outputs
    start = time.time()
    problem = make_copy(copy, row)
    if problem:
        return name, {f"eqy/{module}": ("line gone", problem)}, time.time() - start
    # the file list of nrc_rdc4 holds every unit, the canceller included
    sources = [line.strip() for line in (ROOT / "rtl/nrc_rdc4.f").read_text().splitlines()
               if line.strip() and not line.lstrip().startswith(("+", "-", "#"))]
    sections = []
    for side, root in (("gold", ROOT), ("gate", copy)):
        files = " ".join(str(root / source) for source in sources)
        sections.append(f"[{side}]\nread_slang -I{root / 'rtl/include'} {files} --top {module}\n"
                        f"prep -top {module}\n")
    sections.append("[strategy sat]\nuse sat\ndepth 5\n")
    config = copy / f"{module}.eqy"
    config.write_text("\n".join(sections))
    log = copy / "eqy.log"
    returncode = run_limited(["eqy", "-f", "-j", str(jobs), "-d", str(copy / "eqy"), str(config)],
                             copy, log, timeout)
    text = log.read_text(errors="replace")
    if returncode == 0 and "Successfully proved designs equivalent" in text:
        status = ("equivalent", "eqy proved the mutated module equivalent")
    elif "failed" in text.lower() or "not equivalent" in text.lower():
        status = ("survived", f"eqy found a difference, see {log}")
    else:
        status = ("unclear", f"eqy ended without a result, see {log}")
    return name, {f"eqy/{module}": status}, time.time() - start


def prove_miter(name, copy, module, row, timeout):
    # sequential miter of the unmutated module and a renamed mutated copy, proved by induction
    # with the invariants of the harness in dv/mutants/miter
    start = time.time()
    test = f"miter/{module}"
    problem = make_copy(copy, row)
    if problem:
        return name, {test: ("line gone", problem)}, time.time() - start
    mutated = copy / row["file"]
    text, renamed = re.subn(rf"^module {module}\b", f"module {module}_mutant", mutated.read_text(),
                            flags=re.M)
    if renamed != 1:
        return name, {test: ("unclear", f"module {module} not found once in {row['file']}")}, 0
    mutated.write_text(text)

    # the unmutated file list, then the mutated module and the harness
    listed = ROOT / f"rtl/detect/{module}.f"
    if not listed.exists():
        listed = ROOT / "rtl/nrc_rdc4.f"
    sources = [str(ROOT / line.strip())
               for line in listed.read_text().splitlines()
               if line.strip() and not line.lstrip().startswith(("+", "-", "#"))]
    parameters = "-G TAPS=3 " if module == "nrc_xtc" else ""
    harness = ROOT / f"dv/mutants/miter/{module}_miter.sv"
    number = int(row["id"].lstrip("m"))
    config = copy / f"{module}_miter.sby"
    config.write_text(
        "[options]\nmode prove\ndepth 1\n\n"
        "[engines]\nsmtbmc bitwuzla\n\n"
        "[script]\n"
        f"read_slang -DSYNTHESIS -I{ROOT / 'rtl/include'} {parameters}-G ROW={number} "
        f"{' '.join(sources)} {mutated} {harness} --top {module}_miter\n"
        f"prep -top {module}_miter\nflatten\nopt\nzinit -all\n")
    log = copy / "miter.log"
    run_limited(["sby", "-f", "-d", str(copy / "miter"), str(config)], copy, log, timeout)
    text = log.read_text(errors="replace")
    if "DONE (PASS" in text:
        status = ("equivalent", "the miter of the mutated module is proved by induction")
    elif "DONE (FAIL" in text:
        status = ("survived", f"the miter has a counterexample from reset, see {log}")
    else:
        status = ("unclear", f"the miter ended without a proof (CPU-time limit {timeout} s), "
                             f"see {log}")
    return name, {test: status}, time.time() - start


def prove_formal(name, copy, targets, row, timeout):
    # proofs of dv/formal on the copy, as formal/<proof> or formal/<proof>:<task>; only a failed
    # base case, a trace from reset, kills a row
    start = time.time()
    problem = make_copy(copy, row)
    if problem:
        return name, {test: ("line gone", problem) for test in targets}, time.time() - start
    outcomes = {}
    for test in sorted(targets):
        proof, _, task = test.split("/", 1)[1].partition(":")
        run = copy / "formal" / (proof + (f"_{task}" if task else ""))
        log = run.with_suffix(".log")
        run.parent.mkdir(parents=True, exist_ok=True)
        run_limited(["sby", "-f", "-d", str(run), f"dv/formal/{proof}/{proof}.sby",
                     *([task] if task else [])], copy, log, timeout)
        text = log.read_text(errors="replace")
        if "DONE (PASS" in text:
            outcomes[test] = ("survived", "the proof passes")
        elif "DONE (FAIL" in text:
            outcomes[test] = ("killed", f"the proof fails from reset, see {log}")
        else:
            outcomes[test] = ("unclear", f"the proof ended without a result (CPU-time limit "
                                         f"{timeout} s), see {log}")
    return name, outcomes, time.time() - start


def verdict(passed, detail, log):
    if passed:
        return "survived", ""
    if "CPU-time limit" in detail:
        return "timeout", detail
    text = log.read_text(errors="replace") if log.exists() else ""
    failure = re.search(r"^.*%(Error|Fatal).*$", text, re.M)
    if failure:
        return "killed", failure.group(0).strip()[:160]
    return "unclear", detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", action="append", help="run only rows caught in these suites")
    parser.add_argument("--id", action="append", help="run only these rows")
    parser.add_argument("--jobs", type=int, default=cores(), help="copies built and run at once")
    parser.add_argument("--timeout", type=int, default=3600,
                        help="CPU seconds of each process of a test or proof")
    parser.add_argument("--build", default="build/mutants")
    args = parser.parse_args()

    build = (ROOT / args.build).resolve()
    rows = [row for row in read_table()
            if (not args.suite or row["test"].split("/")[0] in args.suite)
            and (not args.id or row["id"] in args.id)]
    if not rows:
        print("no mutant selected")
        return 1
    build.mkdir(parents=True, exist_ok=True)
    (build / "results.tsv").unlink(missing_ok=True)

    # an unmutated copy per suite runs every catching test, so a test that already fails is
    # never counted as a kill
    catching = {}
    for row in rows:
        if not row["test"].startswith(("eqy/", "miter/")):
            catching.setdefault(row["test"].split("/")[0], set()).add(row["test"])
    work = [(f"clean-{suite}", build / f"clean-{suite}", tests, None)
            for suite, tests in catching.items()]
    work += [(row["id"], build / row["id"], {row["test"]}, row) for row in rows]

    # The top-level copies have a pool of their own, so that their mutants are verilated beside
    # the unmutated build, which is the long pole, while the unit rows run in the other pool.
    # Each pool takes its unmutated copies first, so that a mutant waiting for the objects of
    # its suite never holds up the build it waits for.
    def top_level(tests):
        return next(iter(tests)).split("/")[0] in ("top", "top4")

    work.sort(key=lambda item: (not top_level(item[2]), not item[0].startswith("clean-")))
    clean_built = {suite: threading.Event() for suite in catching}

    results = {}
    pools = {top: concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
             for top in (True, False)}
    jobs = []
    for name, copy, tests, row in work:
        test = next(iter(tests))
        pool = pools[top_level(tests)]
        if test.startswith("eqy/"):
            jobs.append(pool.submit(prove_equivalent, name, copy, test.split("/", 1)[1],
                                    max(1, args.jobs // 2), row, args.timeout))
        elif test.startswith("miter/"):
            jobs.append(pool.submit(prove_miter, name, copy, test.split("/", 1)[1], row,
                                    args.timeout))
        elif test.startswith("formal/"):
            jobs.append(pool.submit(prove_formal, name, copy, tests, row, args.timeout))
        else:
            suite = test.split("/")[0]
            reference = None if row is None else build / f"clean-{suite}" / "build" / suite
            # an unmutated top-level build holds up every mutant of its suite, so it gets
            # every core, and its tests run side by side
            build_jobs = args.jobs if row is None and top_level(tests) else 1
            test_jobs = args.jobs if row is None else 1
            jobs.append(pool.submit(run_copy, name, copy, tests, args.timeout, build_jobs, row,
                                    clean_built[suite], reference, test_jobs))
    for job in concurrent.futures.as_completed(jobs):
        name, outcomes, seconds = job.result()
        results[name] = (outcomes, seconds)
        print(f"{name}  {', '.join(status for status, _ in outcomes.values())}  {seconds:.0f} s",
              flush=True)
    for pool in pools.values():
        pool.shutdown()

    clean = {}
    for suite in catching:
        clean.update(results[f"clean-{suite}"][0])
    broken = {test for test, (status, _) in clean.items() if status != "survived"}
    for test in sorted(broken):
        print(f"catching test {test} does not pass unmutated: {clean[test][1]}")

    # an open row listed in dv/known_failures.txt as mutants/<id> is reported, not failed
    known = read_known_failures()
    failed = 0
    listed = []
    lines = ["id\tfile\tline\tkind\ttest\tstatus\twaiver\tseconds\tdetail"]
    for row in sorted(rows, key=lambda row: row["id"]):
        outcomes, seconds = results[row["id"]]
        status, detail = outcomes[row["test"]]
        if row["test"] in broken and status in ("killed", "survived"):
            status, detail = "not run", "catching test fails unmutated"
        waived = status == "survived" and row["waiver"]
        if status not in ("killed", "equivalent") and not waived:
            if f"mutants/{row['id']}" in known:
                listed.append(row["id"])
            else:
                failed += 1
        lines.append("\t".join([row["id"], row["file"], row["line"], row["kind"], row["test"],
                                status, row["waiver"], f"{seconds:.0f}", detail]))
    (build / "results.tsv").write_text("\n".join(lines) + "\n")

    print()
    for line in lines[1:]:
        name, _, _, kind, test, status, waiver, seconds, detail = line.split("\t")
        note = f"  waived: {waiver}" if waiver and status == "survived" else ""
        note += f"  ({detail})" if status not in ("killed", "survived", "equivalent") else ""
        print(f"{name}  {kind:8}  {status:14}  {test}  {seconds} s{note}")
    statuses = [line.split("\t")[5] for line in lines[1:]]
    for name in listed:
        print(f"KNOWN mutants/{name}  {known[f'mutants/{name}']}")
    print(f"mutants: {statuses.count('killed')} killed, {statuses.count('equivalent')} proved "
          f"equivalent of {len(rows)}, {len(listed)} open and listed in dv/known_failures.txt, "
          f"{failed} open and not listed, see {build}/results.tsv")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
