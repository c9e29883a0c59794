#!/usr/bin/env python3
"""First sync from +-2 % and random phase on rdc1 (4x, 8x), on rdc4 under calibration, and on
rdc4 under calibration with crosstalk of the adjacent tracks (4x, 8x, 15 and 26 dB)."""

import argparse
import concurrent.futures
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
LIMIT = 3000


def run(binary, run_dir, plusargs, seed, timeout):
    run_dir.mkdir(parents=True, exist_ok=True)
    command = [str(binary), f"+seed={seed}", "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}", f"+root={ROOT}", f"+rundir={run_dir}", *plusargs]
    log = run_dir / "sim.log"
    try:
        with log.open("w") as handle:
            result = subprocess.run(command, cwd=run_dir, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        status = result.returncode
    except subprocess.TimeoutExpired:
        status = "time-out"
    return log.read_text(errors="replace"), status == 0, log


def rdc1_case(binary, run_root, mode, sign, seed, timeout):
    offset = 0.02 if sign == "+" else -0.02
    run_dir = run_root / f"rdc1_{mode}_{'plus' if sign == '+' else 'minus'}2_{seed}"
    text, passed, log = run(binary, run_dir, ["+test=acquire", f"+mode={int(mode == '8x')}",
                                              f"+freq_offset={offset}"], seed, timeout)
    found = re.search(r"acquire: .* first sync at bit (-?\d+)", text)
    bits = [("rdc1 " + mode, sign, int(found.group(1)))] if found else []
    return bits, 1, passed, seed, log


def rdc4_case(binary, run_root, seed, timeout):
    run_dir = run_root / f"rdc4_cal_{seed}"
    text, passed, log = run(binary, run_dir, ["+test=cal_acquire", "+cal_cases=top4_acq",
                                              "+max_cycles=40000"], seed, timeout)
    bits = [("rdc4 cal", sign, int(first))
            for sign, first in re.findall(r"beam \d \(([+-])2%\): first frame at source bit (-?\d+)",
                                          text)]
    return bits, 4, passed, seed, log


XTALK_POINTS = [(mode, sign, snr) for mode in ("4x", "8x") for sign in ("plus2", "minus2")
                for snr in (15, 26)]


def xtalk_case(binary, run_root, point, seed, timeout):
    mode, sign, snr = point
    test = f"xtalk_acq_{mode}_{sign}_{snr}db"
    run_dir = run_root / f"rdc4_{test}_{seed}"
    text, passed, log = run(binary, run_dir, [f"+test={test}"], seed, timeout)
    bits = []
    tracks = []
    for track, first in re.findall(
            r"xtalk_acq: beam \d \([+-]2%\) first TRACK at bit (-?\d+), "
            r"first frame at source bit (-?\d+)", text):
        bits.append((f"xtalk {mode} {snr} dB", "+" if sign == "plus2" else "-", int(first)))
        tracks.append((f"xtalk {mode} {snr} dB", "+" if sign == "plus2" else "-", int(track)))
    return bits, 4, passed, seed, log, tracks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--seeds", type=int, default=20)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--builds", choices=("all", "rdc1", "rdc4", "xtalk"), default="all",
                        help="run the cases of one build only, or the crosstalk cases alone")
    args = parser.parse_args()
    suites = {"all": ("top", "top4"), "rdc1": ("top",), "rdc4": ("top4",),
              "xtalk": ("top4",)}[args.builds]

    build_root = (ROOT / args.build).resolve()
    binaries = {}
    for suite in suites:
        binary = build_root / suite / "sim"
        if not binary.exists():
            _, ok, binary, log = run_tests.compile_suite(
                ROOT / "dv" / suite, build_root, [], run_tests.cores())[:4]
            if not ok:
                print(f"acquire: build of {suite} failed, see {log}")
                return 1
        binaries[suite] = binary

    run_root = build_root / "acquire"
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = []
        for seed in range(1, args.seeds + 1):
            if "top" in binaries:
                for index, (mode, sign) in enumerate((m, s) for m in ("4x", "8x") for s in "+-"):
                    jobs.append(pool.submit(rdc1_case, binaries["top"], run_root, mode, sign,
                                            10 * seed + index, args.timeout))
            if "top4" in binaries and args.builds != "xtalk":
                jobs.append(pool.submit(rdc4_case, binaries["top4"], run_root, seed,
                                        args.timeout))
            if "top4" in binaries and args.builds in ("all", "xtalk"):
                for index, point in enumerate(XTALK_POINTS):
                    jobs.append(pool.submit(xtalk_case, binaries["top4"], run_root, point,
                                            100 * seed + index, args.timeout))
        results = [job.result() for job in jobs]

    figures = {}
    tracks = {}
    missing = []
    failed_checks = []
    for bits, expected, passed, seed, log, *extra in results:
        for build, sign, first in (extra[0] if extra else []):
            tracks.setdefault((build, sign), []).append((first, seed))
        if len(bits) != expected:
            missing.append(f"seed {seed}: {len(bits)} of {expected} first-sync figures, see {log}")
        if not passed:
            errors = re.findall(r"ERROR: (.*)", log.read_text(errors="replace"))
            first_error = errors[0] if errors else "no ERROR line"
            failed_checks.append(f"seed {seed}: other checks failed ({first_error}), see {log}")
        for build, sign, first in bits:
            figures.setdefault((build, sign), []).append((first, seed))

    print(f"{'build':17} {'offset':>6} {'runs':>5} {'worst':>6} {'seed':>5} {'mean':>7}")
    worst = -1
    for (build, sign), values in sorted(figures.items()):
        high, seed = max(values)
        bad = any(first < 0 for first, _ in values)
        mean = sum(first for first, _ in values) / len(values)
        print(f"{build:17} {sign + '2 %':>6} {len(values):>5} {high:>6} {seed:>5} {mean:>7.0f}"
              + ("  (no frame in some runs)" if bad else ""))
        worst = max(worst, LIMIT + 1 if bad else high)
    if tracks:
        print(f"{'first TRACK':17} {'offset':>6} {'runs':>5} {'worst':>6} {'seed':>5} {'mean':>7}")
    for (build, sign), values in sorted(tracks.items()):
        high, seed = max(values)
        bad = any(first < 0 for first, _ in values)
        mean = sum(first for first, _ in values) / len(values)
        print(f"{build:17} {sign + '2 %':>6} {len(values):>5} {high:>6} {seed:>5} {mean:>7.0f}"
              + ("  (no TRACK in some runs)" if bad else ""))
    for line in failed_checks:
        print(f"error: {line}")
    for line in missing:
        print(f"error: {line}")
    print(f"acquire: worst first sync at bit {worst}, limit {LIMIT}")
    if missing or failed_checks or worst > LIMIT or worst < 0:
        print("acquire: FAILED")
        return 1
    print("acquire: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
