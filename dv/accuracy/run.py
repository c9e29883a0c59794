#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
from concurrent.futures import ProcessPoolExecutor, as_completed
from dataclasses import replace
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/model"))

import channel  # noqa: E402
import float_rx  # noqa: E402
from bound import snr_at, sync_register  # noqa: E402

FIRST_COUNTED = 6000
AFTER_LOCK = 2000
MARGIN = 12000
LIMIT_DB = 0.3
MATCH = 1024
MATCH_SHIFT = 32
MARKS = 8
RULE = (f"Errors are counted from transmitted bit {FIRST_COUNTED:,} or {AFTER_LOCK:,} bits after lock, "
        "whichever is later, against one alignment found there (the RTL takes its first streamed bit "
        "as lock). Every later bit is compared in chunks of 128. A chunk with more than 16 wrong bits "
        "starts a search for a new alignment within one frame, and a slip found so costs the bits "
        "gained or lost plus the wrong bits around it. Both receivers are scored by "
        "float_rx.count_errors with that search.")


def point_case(params, osr, snr, bits):
    """Channel of one point, with the samples rounded as in the wave file."""
    case = channel.synthesize(replace(params, osr=osr, snr_db=snr, bits=bits + MARGIN))
    case.samples = np.round(case.samples, 4)
    return case


def float_point(params, osr, snr, bits):
    case = point_case(params, osr, snr, bits)
    result = float_rx.receive(case, float_rx.ReceiverParams())
    skip = max(FIRST_COUNTED, result.lock_strobe + AFTER_LOCK)
    errors, total, slips = float_rx.count_errors(case.bits, result.bits, skip,
                                                 search=case.params.frame_len)
    return {"errors": errors, "bits": total, "slips": slips, "note": f"lock {result.lock_strobe}"}


def stream_bits(path):
    bits = []
    for line in path.read_text().splitlines():
        fields = line.split()
        data = int(fields[1], 16)
        bits.extend((data >> b) & 1 for b in range(16))
    return np.array(bits, dtype=np.int8)


def stream_start(case, received):
    # the framer can find a mark before the loops have settled, and the head of the stream is then
    # mostly wrong. Each candidate mark is judged where counting starts, with room for an early slip.
    best = None
    for mark in case.syncs[:MARKS]:
        skip = max(FIRST_COUNTED - mark, AFTER_LOCK)
        got = received[skip:skip + MATCH]
        for shift in range(-MATCH_SHIFT, MATCH_SHIFT + 1):
            low = mark + skip + shift
            if low < 0 or low + got.size > case.bits.size:
                continue
            wrong = int(np.count_nonzero(case.bits[low:low + got.size] != got))
            if best is None or wrong < best[0]:
                best = (wrong, mark)
    return best[1]


def rtl_point(params, osr, snr, bits, sim, work):
    case = point_case(params, osr, snr, bits)
    run_dir = work / f"{osr}x_{snr:g}"
    run_dir.mkdir(parents=True, exist_ok=True)
    channel.write_case(case, run_dir / "channel")

    coef = float_rx.design_preeq(case.params, float_rx.ReceiverParams())
    codes = [int(round(value * 256)) & 0x3FF for value in coef]
    (run_dir / "taps").write_text("".join(f"{code}\n" for code in codes))

    cycles = case.samples.size // 2
    command = [str(sim), f"+wave={run_dir / 'channel.wave'}", f"+taps={run_dir / 'taps'}",
               f"+beats={run_dir / 'beats.trace'}", f"+mode={1 if osr == 8 else 0}",
               f"+sync={sync_register(case.params.sync_pattern):08x}",
               f"+max_cycles={cycles + 20000}", "+verilator+rand+reset+2", "+verilator+seed+1"]
    with open(run_dir / "sim.log", "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=run_dir).returncode
    if status != 0:
        return {"errors": 0, "bits": 0, "slips": 0, "note": f"simulation failed ({status})"}

    received = stream_bits(run_dir / "beats.trace")
    if received.size < FIRST_COUNTED:
        return {"errors": 0, "bits": 0, "slips": 0, "note": f"{received.size} bits streamed"}

    start = stream_start(case, received)
    skip = max(FIRST_COUNTED - start, AFTER_LOCK)
    errors, total, slips = float_rx.count_errors(case.bits[start:], received, skip,
                                                 search=case.params.frame_len)
    return {"errors": errors, "bits": total, "slips": slips, "note": f"stream from bit {start}"}


def gap_bound(curves, at, target):
    """What an unbracketed RTL crossing still says about the gap."""
    rtl = [point["ber"] for point in curves["rtl"]]
    highest = max(point["snr_db"] for point in curves["rtl"])
    if at["float"] is not None and all(ber > target for ber in rtl):
        gap = highest - at["float"]
        verdict = "EXCEEDS" if gap > LIMIT_DB else "may exceed"
        return f"RTL above {highest:g} dB, gap over {gap:.2f} dB, {verdict} {LIMIT_DB} dB"
    return f"whether the gap exceeds {LIMIT_DB} dB is not known"


def crossing_text(value):
    return "not bracketed" if value is None else f"{value:.2f} dB"


def main():
    parser = argparse.ArgumentParser(description="BER of the RTL and the floating-point receiver")
    parser.add_argument("case", help="channel parameter file (JSON)")
    parser.add_argument("--sim", required=True, help="Verilator binary of tb_accuracy")
    parser.add_argument("--work", required=True, help="folder for the per-point files")
    parser.add_argument("--snr", type=float, nargs="+", required=True)
    parser.add_argument("--osr", type=int, nargs="+", default=[4, 8])
    parser.add_argument("--bits", type=int, default=200000, help="counted bits required per point")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--report", help="copy of the printed report")
    args = parser.parse_args()

    params = channel.load_params(args.case)
    sim = Path(args.sim).resolve()
    work = Path(args.work).resolve()
    points = [(osr, snr) for osr in args.osr for snr in args.snr]
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {}
        for key in points:
            jobs[pool.submit(rtl_point, params, *key, args.bits, sim, work)] = (*key, "rtl")
            jobs[pool.submit(float_point, params, *key, args.bits)] = (*key, "float")
        results = {key: {} for key in points}
        for job in as_completed(jobs):
            osr, snr, name = jobs[job]
            results[(osr, snr)][name] = job.result()
            point = results[(osr, snr)][name]
            print(f"done: {osr}x {snr:g} dB {name}, {point['errors']} errors in {point['bits']} bits, "
                  f"{point['slips']} slips", file=sys.stderr, flush=True)

    lines = []

    def say(text=""):
        lines.append(text)
        print(text, flush=True)

    say(f"case {args.case}, at least {args.bits:,} counted bits per point")
    say(RULE)
    failed = False
    for osr in args.osr:
        say(f"\n{osr}x")
        say(f"{'SNR (dB)':>8}  {'receiver':8}  {'BER':>9}  {'errors':>7}  {'bits':>7}  {'slips':>5}  note")
        curves = {"float": [], "rtl": []}
        for snr in args.snr:
            for name in ("float", "rtl"):
                point = results[(osr, snr)][name]
                ber = point["errors"] / point["bits"] if point["bits"] else float("nan")
                say(f"{snr:8.2f}  {name:8}  {ber:9.2e}  {point['errors']:7d}  {point['bits']:7d}  "
                      f"{point['slips']:5d}  {point['note']}")
                if point["bits"] < args.bits:
                    say(f"FAIL: {osr}x {name} at {snr:g} dB counted {point['bits']} bits")
                    failed = True
                curves[name].append({"snr_db": snr, "ber": ber})

        for target, binding in ((1e-3, True), (1e-4, False)):
            at = {name: snr_at(curve, target) for name, curve in curves.items()}
            line = (f"{osr}x BER {target:.0e}: floating point {crossing_text(at['float'])}, "
                    f"RTL {crossing_text(at['rtl'])}")
            if None in at.values():
                say(f"{line}, the SNR points do not bracket it, {gap_bound(curves, at, target)}")
                failed |= binding
                continue
            gap = at["rtl"] - at["float"]
            within = abs(gap) <= LIMIT_DB
            say(f"{line}, gap {gap:+.2f} dB, {'within' if within else 'EXCEEDS'} {LIMIT_DB} dB"
                  + ("" if binding else " (reported only)"))
            failed |= binding and not within

    say("\nACCURACY FAILED" if failed else "\nACCURACY PASSED")
    if args.report:
        Path(args.report).write_text("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
