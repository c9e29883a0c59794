#!/usr/bin/env python3
import re
import sys
from pathlib import Path

SIGNOFF_LINES = {
    "routing": re.compile(r"nets (\d+) unrouted (\d+)$"),
    "drc": re.compile(r"drc (\d+)$"),
    "timing": re.compile(r"(WC|BC) (setup|hold|recovery|removal) wns (-?[\d.]+) tns (-?[\d.]+) "
                         r"endpoints (\d+)$"),
}
TIMING_ORDER = (("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold"), ("WC", "recovery"),
                ("BC", "removal"))
TIMING_KEYS = set(TIMING_ORDER)


def fail(message):
    print(f"check_reports: {message}", file=sys.stderr)
    sys.exit(1)


def synth_cells(path):
    # take the design hierarchy total where synthesis kept submodules, else the top module
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        header = re.match(r"=== (.+) ===$", line.strip())
        if header:
            current = header.group(1)
            continue
        count = re.match(r"\s*(\d+)\s+\S+\s+cells$", line)
        if count and current is not None and current not in sections:
            sections[current] = int(count.group(1))
    return sections


def main():
    if len(sys.argv) != 3:
        fail("usage: check_reports.py WORK_DIR UNIT")
    work = Path(sys.argv[1])
    unit = sys.argv[2]

    stat = work / "reports" / "asap7" / unit / "base" / "synth_stat.txt"
    if not stat.is_file():
        fail(f"missing {stat}")
    sections = synth_cells(stat)
    cells = sections.get("design hierarchy", sections.get(unit))
    if cells is None:
        fail(f"no cell count for {unit} in {stat}")

    signoff = work / "signoff.rpt"
    if not signoff.is_file():
        fail(f"missing {signoff}")
    routing = None
    drc = None
    timing = {}
    for number, line in enumerate(signoff.read_text().splitlines(), 1):
        if not line.strip():
            continue
        for name, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line.strip())
            if match:
                break
        else:
            fail(f"{signoff}:{number}: unparsed line: {line}")
        if name == "routing":
            routing = tuple(int(value) for value in match.groups())
        elif name == "drc":
            drc = int(match.group(1))
        else:
            timing[(match.group(1), match.group(2))] = (float(match.group(3)), float(match.group(4)),
                                                         int(match.group(5)))
    if routing is None:
        fail(f"{signoff}: no routing section")
    if drc is None:
        fail(f"{signoff}: no router drc section")
    missing = TIMING_KEYS - set(timing)
    if missing:
        fail(f"{signoff}: no timing section for {', '.join(' '.join(key) for key in sorted(missing))}")

    problems = []
    if routing[0] == 0:
        problems.append("no signal nets")
    if routing[1]:
        problems.append(f"{routing[1]} unrouted nets")
    if drc:
        problems.append(f"{drc} drc violations")
    for (scene, check), (wns, tns, endpoints) in sorted(timing.items()):
        if endpoints == 0:
            problems.append(f"{scene} {check} timed no endpoint")
        if wns < 0:
            problems.append(f"{scene} {check} wns {wns} ps tns {tns} ps")

    print("unit cells nets unrouted drc WC_setup WC_hold BC_setup BC_hold WC_recovery BC_removal "
          "(wns/tns ps) status")
    figures = " ".join(f"{timing[key][0]}/{timing[key][1]}" for key in TIMING_ORDER)
    status = "pass" if not problems else "fail"
    print(f"{unit} {cells} {routing[0]} {routing[1]} {drc} {figures} {status}")
    for problem in problems:
        print(f"  {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
