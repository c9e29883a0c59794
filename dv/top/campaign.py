#!/usr/bin/env python3
"""Seeded dropout campaign: chunks of the rdc1 top-level testbench, run in parallel."""

import argparse
import concurrent.futures
import random
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT


def run_chunk(binary, run_root, chunk, seed, count, offset, mode, timeout):
    run_dir = run_root / f"chunk{chunk:03d}"
    run_dir.mkdir(parents=True, exist_ok=True)
    command = [str(binary), "+test=dropout_campaign", f"+seed={seed}", f"+dropouts={count}",
               f"+freq_offset={offset:.6f}", f"+mode={mode}", "+report_only=1",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
               f"+root={ROOT}", f"+rundir={run_dir}"]
    log = run_dir / "sim.log"
    try:
        with log.open("w") as handle:
            result = subprocess.run(command, cwd=run_dir, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        status = result.returncode
    except subprocess.TimeoutExpired:
        status = "time-out"
    text = log.read_text(errors="replace")
    summary = re.search(r"campaign: (\d+) dropouts, (\d+) recovered", text)
    misses = re.findall(r"campaign: miss (.*)", text)
    passed = status == 0 and "TEST PASSED" in text
    return chunk, seed, offset, summary, misses, passed, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--dropouts", type=int, default=200)
    parser.add_argument("--chunk", type=int, default=8, help="dropouts per run")
    parser.add_argument("--mode", choices=["4x", "8x"], default="4x")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    build_root = (ROOT / args.build).resolve()
    binary = build_root / "top" / "sim"
    if not binary.exists():
        _, ok, binary, log = run_tests.compile_suite(
            ROOT / "dv/top", build_root, [], run_tests.cores())[:4]
        if not ok:
            print(f"campaign: build failed, see {log}")
            return 1

    # one offset per chunk, drawn across +-2 %
    draw = random.Random(args.seed)
    chunks = []
    left = args.dropouts
    while left > 0:
        count = min(args.chunk, left)
        chunks.append((len(chunks), args.seed * 1000 + len(chunks), count,
                       draw.uniform(-0.02, 0.02)))
        left -= count

    run_root = build_root / "campaign" / args.mode
    mode = 1 if args.mode == "8x" else 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_chunk, binary, run_root, chunk, seed, count, offset, mode,
                            args.timeout)
                for chunk, seed, count, offset in chunks]
        results = [job.result() for job in jobs]

    total = recovered = 0
    broken = []
    for chunk, seed, offset, summary, misses, passed, log in results:
        if summary is None:
            broken.append(f"chunk {chunk} (seed {seed}) gave no summary, see {log}")
            continue
        total += int(summary.group(1))
        recovered += int(summary.group(2))
        for miss in misses:
            print(f"miss: {args.mode} {miss}")
        if not passed:
            broken.append(f"chunk {chunk} (seed {seed}, offset {offset:+.4f}) failed other "
                          f"checks, see {log}")
    for line in broken:
        print(f"error: {line}")

    missed = total - recovered
    print(f"campaign: {args.mode}, {total} dropouts, {recovered} recovered within 100 bits "
          f"with no slip, {missed} missed ({100.0 * missed / max(total, 1):.1f} %)")
    if broken or total < args.dropouts or missed * 20 > total:
        print("campaign: FAILED")
        return 1
    print("campaign: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
