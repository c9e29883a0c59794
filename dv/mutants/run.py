#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its catching test."""

import argparse
import concurrent.futures
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
COPIED = ["rtl", "dv", "Makefile"]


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


def make_copy(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, target / name,
                            ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
        else:
            shutil.copy2(source, target / name)


def labels(entries):
    names = [entry[0] for entry in entries]
    return ["_".join([entry[0], *(arg.lstrip("+").replace("=", "-") for arg in entry[1:])])
            if names.count(entry[0]) > 1 else entry[0] for entry in entries]


def keep_tests(copy, tests):
    # leave only the catching tests in each suite; returns the runner's new label of each
    renamed = {}
    for suite in {test.split("/")[0] for test in tests}:
        listing = copy / ("dv/top" if suite == "top" else f"dv/unit/{suite}") / "tests.txt"
        if not listing.exists():
            continue
        entries = [line.split("#", 1)[0].split() for line in listing.read_text().splitlines()]
        entries = [entry for entry in entries if entry]
        kept = [(entry, f"{suite}/{label}") for entry, label in zip(entries, labels(entries))
                if f"{suite}/{label}" in tests]
        for (entry, old), new in zip(kept, labels([entry for entry, _ in kept])):
            renamed[old] = f"{suite}/{new}"
        listing.write_text("".join(" ".join(entry) + "\n" for entry, _ in kept))
    return renamed


def apply_mutant(copy, row):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        # the line may have moved; take it only where its text is still unique
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return ""


def run_tests(copy, suites, timeout):
    command = [sys.executable, "dv/run_tests.py", "--build", "build/run", "--no-pytest",
               "--timeout", str(timeout)]
    for suite in sorted(suites):
        command += ["--suite", suite]
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True)
    (copy / "run.log").write_text(result.stdout + result.stderr)
    return result.stdout


def outcome(copy, output, row):
    suite = row["test"].split("/")[0]
    if f"BUILD FAILED {suite}" in output:
        return "does not build", f"see {copy}/build/run/{suite}/compile.log"
    lines = [line for line in output.splitlines()
             if re.match(r"(PASS|FAIL|KNOWN) ", line) and f" {suite}/" in f" {line.split()[1]}"]
    if len(lines) != 1:
        return "not run", f"runner reported {len(lines)} results, see {copy}/run.log"
    verdict = lines[0].split()[0]
    if verdict == "PASS":
        return "survived", ""
    if "wall-clock" in lines[0]:
        return "timeout", lines[0]
    logs = list((copy / "build/run" / suite / "runs").glob("*/sim.log"))
    text = logs[0].read_text(errors="replace") if logs else ""
    failure = re.search(r"^.*%(Error|Fatal).*$", text, re.M)
    if verdict == "FAIL" and failure:
        return "killed", failure.group(0).strip()[:160]
    return "unclear", lines[0]


def run_row(row, build, timeout):
    start = time.time()
    copy = build / row["id"]
    make_copy(copy)
    keep_tests(copy, {row["test"]})
    problem = apply_mutant(copy, row)
    if problem:
        return row["id"], problem, "", time.time() - start
    output = run_tests(copy, {row["test"].split("/")[0]}, timeout)
    status, detail = outcome(copy, output, row)
    return row["id"], status, detail, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", action="append", help="run only rows caught in these suites")
    parser.add_argument("--id", action="append", help="run only these rows")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--build", default="build/mutants")
    args = parser.parse_args()

    build = (ROOT / args.build).resolve()
    rows = [row for row in read_table()
            if (not args.suite or row["test"].split("/")[0] in args.suite)
            and (not args.id or row["id"] in args.id)]
    if not rows:
        print("no mutant selected")
        return 1

    # clean run first, so a test that already fails is never counted as a kill
    clean = build / "clean"
    make_copy(clean)
    tests = {row["test"] for row in rows}
    renamed = keep_tests(clean, tests)
    clean_output = run_tests(clean, {test.split("/")[0] for test in tests}, args.timeout)
    passing = {line.split()[1] for line in clean_output.splitlines() if line.startswith("PASS ")}
    broken = {test for test in tests if renamed.get(test) not in passing}
    for test in sorted(broken):
        print(f"catching test {test} does not pass unmutated, see {clean}/run.log")

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {}
        for row in rows:
            if row["test"] in broken:
                results.append((row["id"], "not run", "catching test fails unmutated", 0.0))
            else:
                jobs[pool.submit(run_row, row, build, args.timeout)] = row
        for job in concurrent.futures.as_completed(jobs):
            results.append(job.result())
            print(f"{job.result()[0]}  {job.result()[1]}", flush=True)

    by_id = {row["id"]: row for row in rows}
    failed = 0
    lines = ["id\tfile\tline\tkind\ttest\tstatus\twaiver\tseconds\tdetail"]
    for name, status, detail, seconds in sorted(results):
        row = by_id[name]
        waived = status == "survived" and row["waiver"]
        if status != "killed" and not waived:
            failed += 1
        lines.append("\t".join([name, row["file"], row["line"], row["kind"], row["test"], status,
                                row["waiver"], f"{seconds:.0f}", detail]))
    (build / "results.tsv").write_text("\n".join(lines) + "\n")

    print()
    for line in lines[1:]:
        name, _, _, kind, test, status, waiver, seconds, _ = line.split("\t")
        note = f"  waived: {waiver}" if waiver and status == "survived" else ""
        print(f"{name}  {kind:8}  {status:14}  {test}  {seconds} s{note}")
    killed = sum(1 for result in results if result[1] == "killed")
    print(f"mutants: {killed} killed of {len(results)}, {failed} open, see {build}/results.tsv")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
