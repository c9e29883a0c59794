#!/usr/bin/env python3
"""Merge the coverage data of the last test run and write the RTL line, branch and cover point summary."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import read_known_failures, read_tests, suites  # noqa: E402

TARGET = 90.0


def coverage_tool(*args):
    subprocess.run(["verilator_coverage", *args], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)


def read_exclusions():
    excluded = defaultdict(set)
    for number, line in enumerate((ROOT / "dv/coverage/exclusions.txt").read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        match = re.fullmatch(r'(rtl/\S+):(\d+)(?:-(\d+))?\s+"([^"]+)"\s+(\S.*)', line)
        if not match:
            sys.exit(f"exclusions.txt:{number}: expected '<rtl file>:<line>[-<line>] \"<text>\" <reason>'")
        path, first, last = match[1], int(match[2]), int(match[3] or match[2])
        source = (ROOT / path).read_text().splitlines()

        # a stale line number fails here rather than excluding other code
        if last < first or last > len(source) or source[first - 1].strip() != match[4]:
            sys.exit(f"exclusions.txt:{number}: line {first} of {path} is not '{match[4]}'")
        excluded[path].update(range(first, last + 1))
    return excluded


def read_info(path, excluded):
    # per file: line -> hit, (line, block, arm) -> hit
    lines, branches = defaultdict(dict), defaultdict(dict)
    source = None
    for record in path.read_text().splitlines():
        tag, _, value = record.partition(":")
        if tag == "SF":
            source = value if value.startswith("rtl/") else None
        elif source and tag in ("DA", "BRDA"):
            fields = value.split(",")
            line = int(fields[0])
            if line in excluded[source]:
                continue
            if tag == "DA":
                lines[source][line] = lines[source].get(line, False) or int(fields[1]) > 0
            else:
                arm = tuple(fields[:3])
                hit = fields[3] not in ("-", "0")
                branches[source][arm] = branches[source].get(arm, False) or hit
    return lines, branches


def read_cover_points(path):
    points = defaultdict(int)
    for record in path.read_text().splitlines():
        if not record.startswith("C '"):
            continue
        key, count = record[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        if fields.get("page", "").startswith("v_user") and fields.get("f", "").startswith("rtl/"):
            points[(fields["f"], fields.get("o", "?"))] += int(count)
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row(name, line_hits, branch_hits):
    return (f"{name:<36} {sum(line_hits):>5} / {len(line_hits):<5} {percent(sum(line_hits), len(line_hits)):6.1f} %"
            f"   {sum(branch_hits):>5} / {len(branch_hits):<5} {percent(sum(branch_hits), len(branch_hits)):6.1f} %")


def ranges(numbers):
    spans = []
    for number in sorted(set(numbers)):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return " ".join(str(first) if first == last else f"{first}-{last}" for first, last in spans)


def point_hits(runs, names):
    # per test, so a point can be traced to the tests that reach it
    hits = defaultdict(list)
    missing = []
    absent = []
    for suite_dir in suites():
        if not (runs / suite_dir.name / "runs").is_dir():
            absent.append(suite_dir.name)
            continue
        for _, label, _ in read_tests(suite_dir):
            path = runs / suite_dir.name / "runs" / label / "coverage.dat"
            if not path.exists():
                missing.append(f"{suite_dir.name}/{label}")
                continue
            for (source, name), count in read_cover_points(path).items():
                if name in names:
                    hits[(source, name)].append((f"{suite_dir.name}/{label}", count))
    report = []
    for name in names:
        found = sorted(key for key in hits if key[1] == name)
        if not found:
            report.append(f"{name}: no test data holds this point")
        for source, _ in found:
            tests = [f"{test} {count}" for test, count in hits[(source, name)] if count]
            report.append(f"{name} ({source}): {', '.join(tests) if tests else 'MISSED'}")
    if absent:
        report.append(f"suites not run in {runs}: {' '.join(absent)}")
    if missing:
        report.append(f"tests without data in {runs}: {' '.join(missing)}")
    print("\n".join(report))
    return 0 if all(any(key[1] == name for key in hits) for name in names) else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", help="build folder of a run of dv/run_tests.py")
    parser.add_argument("--hits", nargs="+", metavar="POINT",
                        help="list the tests that hit these cover points, and merge nothing")
    args = parser.parse_args()
    runs = Path(args.runs).resolve()
    if args.hits:
        return point_hits(runs, args.hits)
    out = runs / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    problems = []
    known = read_known_failures()

    # data files of the last full run of dv/run_tests.py
    if not (runs / "results.txt").exists():
        sys.exit(f"no finished test run in {runs}: run make test first")
    data = []
    for suite_dir in suites():
        for _, label, _ in read_tests(suite_dir):
            path = runs / suite_dir.name / "runs" / label / "coverage.dat"
            if path.exists():
                data.append(path)
            else:
                name = f"{suite_dir.name}/{label}"
                note = " (known failure)" if name in known else ""
                problems.append(f"no coverage data from {name}{note}")
    failing = [line.split()[1] for line in (runs / "results.txt").read_text().splitlines()
               if line.startswith(("FAIL ", "KNOWN "))]

    # every RTL module with zero counts, so code no test reaches still counts
    inventory = runs / "inventory" / "coverage.dat"
    if not inventory.exists():
        sys.exit(f"missing {inventory}")
    zeroed = out / "inventory_zero.dat"
    zeroed.write_text(re.sub(r"' \d+$", "' 0", inventory.read_text(), flags=re.M))

    # merge
    merged = out / "merged.dat"
    coverage_tool("--write", str(merged), str(zeroed), *map(str, data))
    for kind in ("line", "branch"):
        coverage_tool("--filter-type", kind, "--write-info", str(out / f"{kind}.info"), str(merged))
    coverage_tool("--annotate", str(out / "annotated"), "--annotate-min", "1", str(merged))

    excluded = read_exclusions()
    lines, _ = read_info(out / "line.info", excluded)
    _, branches = read_info(out / "branch.info", excluded)
    points = read_cover_points(merged)

    # tables
    report = [f"{'file':<36} {'lines':<22}   {'branches':<22}"]
    total_lines, total_branches = [], []
    by_directory = defaultdict(lambda: ([], []))
    for source in sorted(set(lines) | set(branches)):
        line_hits = list(lines[source].values())
        branch_hits = list(branches[source].values())
        report.append(row(source, line_hits, branch_hits))
        directory = str(Path(source).parent)
        by_directory[directory][0].extend(line_hits)
        by_directory[directory][1].extend(branch_hits)
        total_lines += line_hits
        total_branches += branch_hits
    report.append("")
    for directory, (line_hits, branch_hits) in sorted(by_directory.items()):
        report.append(row(directory, line_hits, branch_hits))
    report.append(row("total", total_lines, total_branches))
    report.append(f"excluded lines: {sum(len(lines) for lines in excluded.values())}")

    report += ["", "missed lines and branch lines"]
    for source in sorted(set(lines) | set(branches)):
        missed_lines = [line for line, hit in lines[source].items() if not hit]
        missed_arms = [int(arm[0]) for arm, hit in branches[source].items() if not hit]
        if missed_lines or missed_arms:
            report.append(f"{source}: lines {ranges(missed_lines) or '-'}; branches {ranges(missed_arms) or '-'}")

    # a missed point listed in dv/known_failures.txt as coverage/<point> is reported, not failed
    listed = {name.split("/", 1)[1] for name in read_known_failures() if name.startswith("coverage/")}
    report += ["", "cover points"]
    for (source, name), count in sorted(points.items()):
        state = "hit" if count else "KNOWN" if name in listed else "MISSED"
        report.append(f"{state:<7} {count:>9}  {source} {name}")
    missed = sum(1 for (_, name), count in points.items() if not count and name not in listed)
    hit = sum(1 for count in points.values() if count)
    report.append(f"cover points hit: {hit} of {len(points)}, {len(points) - hit - missed} missed and listed")
    if not points:
        problems.append("no cover points in the data")

    line_score = percent(sum(total_lines), len(total_lines))
    branch_score = percent(sum(total_branches), len(total_branches))
    if line_score < TARGET:
        problems.append(f"line coverage {line_score:.1f} % is under {TARGET:.0f} %")
    if branch_score < TARGET:
        problems.append(f"branch coverage {branch_score:.1f} % is under {TARGET:.0f} %")
    if missed:
        problems.append(f"{missed} cover point(s) never hit")

    if failing:
        report += ["", "counted from failing tests: " + " ".join(failing)]
    report += [""] + problems + ["COVERAGE FAILED" if problems else "COVERAGE PASSED"]
    (out / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
