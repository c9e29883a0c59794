#!/usr/bin/env python3
import argparse
import json
import math
import subprocess
import sys
import time
from concurrent.futures import ProcessPoolExecutor, as_completed
from dataclasses import replace
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/model"))
sys.path.insert(0, str(ROOT / "dv/accuracy"))

import channel  # noqa: E402
import float_rx  # noqa: E402
import xtalk  # noqa: E402
from bound import snr_at, sync_register  # noqa: E402
from run import FIRST_COUNTED, AFTER_LOCK, MARGIN, stream_bits, stream_start  # noqa: E402

BEAMS = xtalk.BEAMS
INNER = (1, 2)
XTALK_DB = -16.0
LIMIT_DB = 0.3
XTC_CTRL_RESET = 0x0014_0400
XTC_ON = XTC_CTRL_RESET | 0x3
SKEW_LIMIT = 8
# the reference of strobe n meets the post-equalizer output that carries the track at n - 5
TARGET = (3, 4, 4, 3)
PHASE_LOCK = 0x08
XTC_TAPS = 5
FLOOR_SNR = 40.0
NOT_RUN = {"errors": 0, "bits": 0, "slips": 0, "exits": 0, "track": -1}
FLOOR_BITS = 60000


def point_cases(params, snr, bits):
    """The four beams of one point, with the samples rounded as in the wave files."""
    cases = channel.synthesize_tracks(xtalk.tracks_params(params, bits + MARGIN, snr, XTALK_DB))
    for case in cases:
        case.samples = np.round(case.samples, 4)
    return cases


def skew_field(channel_skew):
    wanted = -int(math.floor(channel_skew + 0.5))
    return max(-SKEW_LIMIT, min(SKEW_LIMIT, wanted)), wanted


def skew_word(beam):
    lower, _ = skew_field(xtalk.SKEWS[beam][0])
    upper, _ = skew_field(xtalk.SKEWS[beam][1])
    return ((upper & 0x1F) << 8) | (lower & 0x1F)


def timing_registers(lock):
    gain = (lock["ki_trk_shift"] << 24) | (0x09 << 16) | (lock["kp_trk_shift"] << 8) | 0x02
    locking = 0x0D00_0000 | (lock["ph_lock_thr"] << 16) | 0x8000 | lock.get("fd_win_shift", 6)
    track = ((lock["reacq_level"] << 24) | (lock["fd_grid_thr"] << 16)
             | (lock["ph_exit_shift"] << 8) | lock["ph_exit_thr"])
    return {"tim_gain": gain, "tim_lock": locking, "tim_track": track}


def reference_autocorrelation(bits):
    """Autocorrelation of a neighbour's reference at bit spacing, taken as its NRZ data through
    the target, lags 0 to 4."""
    nrz = 2.0 * np.asarray(bits, dtype=float) - 1.0
    reference = np.convolve(nrz, TARGET, mode="valid")
    return np.array([np.mean(reference[:reference.size - lag] * reference[lag:])
                     for lag in range(XTC_TAPS)])


def settled_bit(snapshots, correlations, floor_fraction):
    """The floating-point study's rule on the crosstalk that the taps leave. The residual of a
    read is F + sum over neighbours of d'Rd, where d is the taps less their mean c over the last
    half of the run and R the reference autocorrelation. F is the part that no tap setting
    removes, taken as the fraction that the floating-point receiver leaves with the same windows,
    so that F = f / (1 - f) * sum of c'Rc. Windows span 4,000 bits in steps of 1,000 bits."""
    count = xtalk.WINDOW // xtalk.STEP
    if len(snapshots) < 2 * count:
        return None
    half = len(snapshots) // 2
    finals = {key: np.mean([taps[key] for _, taps in snapshots[half:]], axis=0)
              for key in snapshots[0][1]}
    matrices = {key: np.array([[lags[abs(row - col)] for col in range(XTC_TAPS)]
                               for row in range(XTC_TAPS)])
                for key, lags in correlations.items()}
    floor = floor_fraction / (1.0 - floor_fraction) * sum(
        float(final @ matrices[key] @ final) for key, final in finals.items())
    power = []
    for _, taps in snapshots:
        total = floor
        for key, final in finals.items():
            delta = np.asarray(taps[key], dtype=float) - final
            total += float(delta @ matrices[key] @ delta)
        power.append(total)
    power = np.array(power)
    last = np.mean(power[half:])
    windows = np.array([np.mean(power[first:first + count])
                        for first in range(power.size - count + 1)])
    above = np.flatnonzero(windows > last * 10.0 ** 0.1)
    first = 0 if above.size == 0 else above[-1] + 1
    return int(snapshots[first][0] + xtalk.WINDOW)


def rtl_settled(run_dir, beam, cycles_per_bit, floor_fraction):
    start, _, snapshots, _ = read_log(run_dir / "xtalk.log", cycles_per_bit)
    correlations = {}
    for neighbour, other in ((0, beam - 1), (1, beam + 1)):
        if 0 <= other < BEAMS:
            bits = np.loadtxt(run_dir / f"beam{other}.bits", dtype=int)
            correlations[neighbour] = reference_autocorrelation(bits)
    return settled_bit(snapshots[beam], correlations, floor_fraction)


def read_log(path, cycles_per_bit):
    start = None
    states = {b: [] for b in range(BEAMS)}
    snapshots = {b: [] for b in range(BEAMS)}
    counters = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields[0] == "start":
            start = int(fields[1])
        elif fields[0] == "status":
            states[int(fields[2])].append((int(fields[1]), int(fields[3], 16)))
        elif fields[0] == "taps":
            cycle, beam, neighbour = (int(value) for value in fields[1:4])
            bit = (cycle - start) // cycles_per_bit
            taps = [int(value) / 2.0 ** 14 for value in fields[4:]]
            if snapshots[beam] and snapshots[beam][-1][0] == bit:
                snapshots[beam][-1][1][neighbour] = taps
            else:
                snapshots[beam].append((bit, {neighbour: taps}))
        elif fields[0] == "counters":
            counters[int(fields[1])] = {name: int(value) for name, value in
                                        (item.split("=") for item in fields[2:])}
    return start, states, snapshots, counters


def loop_summary(states, start, cycles_per_bit):
    """First bit in TRACK (phase_lock) and the exits from it seen by the STATUS polls."""
    first = None
    exits = 0
    locked = False
    for cycle, status in states:
        now = bool(status & PHASE_LOCK)
        if now and first is None:
            first = (cycle - start) // cycles_per_bit
        exits += locked and not now
        locked = now
    return first, exits


def stream_flags(path):
    """Frames that the framer marked slipped, unsynchronized or truncated."""
    slipped = unsynced = truncated = 0
    for line in path.read_text().splitlines():
        user = int(line.split()[2], 16)
        if user & 0x1:
            slipped += bool(user & 0x2)
            unsynced += bool(user & 0x4)
        truncated += bool(user & 0x8)
    return slipped, unsynced, truncated


def rtl_point(params, snr, cancel, bits, sim, work, lock, registers):
    began = time.time()
    cases = point_cases(params, snr, bits)
    run_dir = work / f"{snr:g}_{'on' if cancel else 'off'}"
    run_dir.mkdir(parents=True, exist_ok=True)
    for beam, case in enumerate(cases):
        channel.write_case(case, run_dir / f"beam{beam}")

    coef = float_rx.design_preeq(cases[1].params, float_rx.ReceiverParams())
    codes = [int(round(value * 256)) & 0x3FF for value in coef]
    (run_dir / "taps").write_text("".join(f"{code}\n" for code in codes))

    cycles_per_bit = params.osr // 2
    cycles = max(case.samples.size for case in cases) // 2
    command = [str(sim), f"+taps={run_dir / 'taps'}", f"+log={run_dir / 'xtalk.log'}",
               f"+mode={1 if params.osr == 8 else 0}",
               f"+sync={sync_register(params.sync_pattern):08x}",
               f"+xtc_ctrl={XTC_ON if cancel else XTC_CTRL_RESET:08x}",
               f"+tap_period={1000 * cycles_per_bit}",
               f"+max_cycles={cycles + 40000}", "+verilator+rand+reset+2", "+verilator+seed+1"]
    command += [f"+{name}={value}" for name, value in registers.items()]
    for beam in range(BEAMS):
        command += [f"+wave{beam}={run_dir / f'beam{beam}.wave'}",
                    f"+beats{beam}={run_dir / f'beats{beam}.trace'}",
                    f"+skew{beam}={skew_word(beam):04x}"]
    with open(run_dir / "sim.log", "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=run_dir).returncode
    minutes = (time.time() - began) / 60.0
    if status != 0:
        return {"failed": f"simulation failed ({status})", "minutes": minutes}

    start, states, snapshots, counters = read_log(run_dir / "xtalk.log", cycles_per_bit)
    beams = {}
    for beam, case in enumerate(cases):
        received = stream_bits(run_dir / f"beats{beam}.trace")
        first_track, exits = loop_summary(states[beam], start, cycles_per_bit)
        slipped, unsynced, truncated = stream_flags(run_dir / f"beats{beam}.trace")
        out = {"track": first_track, "exits": exits, "slip_frames": slipped,
               "unsync_frames": unsynced, "truncated": truncated,
               "counters": counters.get(beam, {})}
        if received.size < FIRST_COUNTED:
            out.update(errors=0, bits=0, slips=0, note=f"{received.size} bits streamed")
        else:
            mark = stream_start(case, received)
            skip = max(FIRST_COUNTED - mark, AFTER_LOCK)
            errors, total, slips = float_rx.count_errors(case.bits[mark:], received, skip,
                                                         search=case.params.frame_len)
            out.update(errors=errors, bits=total, slips=slips, note=f"stream from bit {mark}")
        if cancel:
            out["final_taps"] = {key: [round(value, 4) for value in taps]
                                 for key, taps in snapshots[beam][-1][1].items()}
        beams[beam] = out
    return {"beams": beams, "minutes": minutes}


def float_point(params, snr, beam, cancel, bits, lock):
    began = time.time()
    cases = point_cases(params, snr, bits)
    receiver = receiver_params(lock)
    neighbours = None
    if cancel:
        neighbours = [cases[other] if 0 <= other < BEAMS else None for other in (beam - 1, beam + 1)]
        receiver = replace(receiver, xtc_skew=tuple(round(skew) for skew in xtalk.SKEWS[beam]))
    result = float_rx.receive(cases[beam], receiver, neighbours)
    skip = max(FIRST_COUNTED, result.lock_strobe + AFTER_LOCK)
    errors, total, slips = float_rx.count_errors(cases[beam].bits, result.bits, skip,
                                                 search=cases[beam].params.frame_len)
    out = {"errors": errors, "bits": total, "slips": slips, "exits": len(result.track_exits),
           "track": result.track_entries[0] if len(result.track_entries) else -1,
           "minutes": (time.time() - began) / 60.0}
    if cancel and result.residual is not None:
        out["settled"], _ = xtalk.converged_bit(result.residual)
    return out


def receiver_params(lock):
    return float_rx.ReceiverParams(ph_lock_thr=lock["ph_lock_thr"] / 128,
                                   ph_exit_thr=lock["ph_exit_thr"] / 128,
                                   ph_exit_shift=lock["ph_exit_shift"],
                                   fd_grid_thr=lock["fd_grid_thr"] / 128,
                                   kp_trk_shift=lock["kp_trk_shift"],
                                   ki_trk_shift=lock["ki_trk_shift"],
                                   fd_win_shift=lock.get("fd_win_shift", 6))


def floor_point(params, beam, lock):
    """Fraction of the crosstalk power that the floating-point canceller leaves without noise,
    with its windows where the RTL's clamped skew fields put them."""
    began = time.time()
    cases = point_cases(params, FLOOR_SNR, FLOOR_BITS - MARGIN)
    skews = tuple(-skew_field(skew)[0] for skew in xtalk.SKEWS[beam])
    neighbours = [cases[other] if 0 <= other < BEAMS else None for other in (beam - 1, beam + 1)]
    plain = float_rx.receive(cases[beam], receiver_params(lock))
    cancelled = float_rx.receive(cases[beam], replace(receiver_params(lock), xtc_skew=skews),
                                 neighbours)
    before = np.mean(plain.residual[FIRST_COUNTED:] ** 2)
    after = np.mean(cancelled.residual[cancelled.residual.size // 2:] ** 2)
    return {"fraction": float(after / before), "skews": list(skews),
            "minutes": (time.time() - began) / 60.0}


def ber_of(point):
    return point["errors"] / point["bits"] if point.get("bits") else float("nan")


def result_path(work, key):
    return work / ("_".join(str(part) for part in key) + ".json")


def run_jobs(args, params, lock, registers, sim, work):
    """Every point not already stored in work, each result written there as it ends."""
    keys = [("rtl", snr, cancel) for snr in args.snr for cancel in (True, False)]
    keys += [("float", snr, beam, cancel) for snr in args.snr for beam in args.float_beams
             for cancel in (True, False)]
    keys += [("floor", beam) for beam in range(BEAMS)]
    work.mkdir(parents=True, exist_ok=True)
    jobs = {}
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for key in keys:
            if args.reuse and result_path(work, key).exists():
                continue
            if key[0] == "rtl":
                job = pool.submit(rtl_point, params, key[1], key[2], args.bits, sim, work, lock,
                                  registers)
            elif key[0] == "floor":
                job = pool.submit(floor_point, params, key[1], lock)
            else:
                job = pool.submit(float_point, params, *key[1:], args.bits, lock)
            jobs[job] = key
        for job in as_completed(jobs):
            key = jobs[job]
            result = job.result()
            result_path(work, key).write_text(json.dumps(result, indent=1, default=lambda value: value.item()))
            print(f"done: {key} in {result['minutes']:.1f} min", file=sys.stderr, flush=True)
    results = {}
    for key in keys:
        result = json.loads(result_path(work, key).read_text())
        if key[0] == "rtl" and "beams" in result:
            result["beams"] = {int(beam): value for beam, value in result["beams"].items()}
        results[key] = result
    return results


def departure(snr, rtl_ber, curve):
    """SNR of the point less the SNR at which the floating-point curve has the RTL's BER."""
    if not rtl_ber > 0:
        return None
    found = snr_at(curve, rtl_ber)
    return None if found is None else snr - found


def main():
    parser = argparse.ArgumentParser(description="nrc_rdc4 RTL on the crosstalk channel")
    parser.add_argument("case", help="single-track channel parameter file (JSON)")
    parser.add_argument("--sim", required=True, help="Verilator binary of tb_xtalk")
    parser.add_argument("--work", required=True, help="folder for the per-point files")
    parser.add_argument("--snr", type=float, nargs="+", required=True)
    parser.add_argument("--bits", type=int, default=200000, help="counted bits required per point")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--lock", default="{}",
                        help="JSON object of timing fields that replace the crosstalk settings")
    parser.add_argument("--registers", default="{}",
                        help="JSON object of whole timing registers (tim_gain, tim_lock, "
                             "tim_track) that replace those built from the fields")
    parser.add_argument("--float-beams", type=int, nargs="+", default=list(range(BEAMS)),
                        help="beams that the floating-point receiver runs")
    parser.add_argument("--reuse", action="store_true",
                        help="keep the results already stored in the work folder")
    parser.add_argument("--report", help="copy of the printed report")
    args = parser.parse_args()

    params = channel.load_params(args.case)
    lock = dict(xtalk.LOCK_SETTINGS)
    lock.update(json.loads(args.lock))
    registers = dict(timing_registers(lock), **json.loads(args.registers))
    sim = Path(args.sim).resolve()
    work = Path(args.work).resolve()
    began = time.time()
    results = run_jobs(args, params, lock, registers, sim, work)

    lines = []

    def say(text=""):
        lines.append(text)
        print(text, flush=True)

    say(f"case {args.case}, four beams, each neighbour at {XTALK_DB:g} dB, skews "
        + ", ".join(f"beam {b} {xtalk.SKEWS[b][0]:+g}/{xtalk.SKEWS[b][1]:+g}" for b in range(BEAMS))
        + " bits")
    say("timing registers: " + ", ".join(f"{name} {value:08x}" for name, value in registers.items()))
    fields = []
    for beam in range(BEAMS):
        for neighbour in (0, 1):
            other = beam - 1 + 2 * neighbour
            if 0 <= other < BEAMS:
                used, wanted = skew_field(xtalk.SKEWS[beam][neighbour])
                fields.append(f"beam {beam} neighbour {neighbour}: {used}"
                              + ("" if used == wanted else f" (centring needs {wanted})"))
    say("skew fields: " + "; ".join(fields))
    rtl_minutes = [r["minutes"] for key, r in results.items() if key[0] == "rtl"]
    float_minutes = [r["minutes"] for key, r in results.items() if key[0] == "float"]
    say("crosstalk left by the floating-point canceller without noise, with the RTL's windows: "
        + ", ".join(f"beam {beam} {results[('floor', beam)]['fraction']:.3f}"
                    for beam in range(BEAMS)))
    say(f"RTL runs {min(rtl_minutes):.1f} to {max(rtl_minutes):.1f} min each, floating-point "
        f"points {min(float_minutes):.1f} to {max(float_minutes):.1f} min, this call "
        f"{(time.time() - began) / 60.0:.1f} min")

    curves = {}
    for key, result in results.items():
        if key[0] == "float":
            _, snr, beam, cancel = key
            curves.setdefault(("float", beam, cancel), []).append(
                {"snr_db": snr, "ber": ber_of(result)})
        elif "beams" in result:
            _, snr, cancel = key
            for beam, point in result["beams"].items():
                curves.setdefault(("rtl", beam, cancel), []).append(
                    {"snr_db": snr, "ber": ber_of(point)})

    failed = False
    say("\nPer point, RTL/floating point where both are given. gap: SNR of the point less the SNR "
        "at which the floating-point curve has the RTL's BER. track: first bit in TRACK. "
        "framer: slipped/unsynchronized/truncated frames/CNT_SLIPS of the RTL.")
    say(f"{'SNR':>5} {'beam':>4} {'canc':>4}  {'RTL BER':>9} {'float BER':>9} {'gap':>6}  "
        f"{'bits':>6} {'slips':>7} {'exits':>7} {'track':>11}  {'settled':>13}  framer  note")
    for beam in range(BEAMS):
        for cancel in (True, False):
            for snr in args.snr:
                rtl = results[("rtl", snr, cancel)]
                ref = results.get(("float", snr, beam, cancel), NOT_RUN)
                if "failed" in rtl:
                    say(f"{snr:5.1f} {beam:4d} {'on' if cancel else 'off':>4}  {rtl['failed']}")
                    failed = True
                    continue
                point = rtl["beams"][beam]
                gap = departure(snr, ber_of(point), curves.get(("float", beam, cancel), []))
                gap_text = "-" if gap is None else f"{gap:+.2f}"
                settled = ""
                if cancel:
                    rtl_bit = rtl_settled(work / f"{snr:g}_on", beam, params.osr // 2,
                                          results[("floor", beam)]["fraction"])
                    settled = f"{rtl_bit}/{ref.get('settled')}"
                count = point["counters"]
                say(f"{snr:5.1f} {beam:4d} {'on' if cancel else 'off':>4}  {ber_of(point):9.2e} "
                    f"{ber_of(ref):9.2e} {gap_text:>6}  {point['bits']:6d} "
                    f"{point['slips']:3d}/{ref['slips']:<3d} {point['exits']:3d}/{ref['exits']:<3d} "
                    f"{str(point['track']):>5}/{ref['track']:<5d}  {settled:>13}  "
                    f"{point['slip_frames']}/{point['unsync_frames']}/{point['truncated']}/"
                    f"{count.get('CNT_SLIPS', -1)}  {point['note']}")
                if point["bits"] < args.bits or (ref is not NOT_RUN and ref["bits"] < args.bits):
                    say(f"FAIL: beam {beam} at {snr:g} dB counted {point['bits']} (RTL) and "
                        f"{ref['bits']} (floating point) bits")
                    failed = True

    say("\nSNR at BER 1e-3, interpolated in log BER")
    say(f"{'beam':>4} {'canceller':>9}  {'RTL':>11}  {'float':>11}  {'gap':>8}")
    for beam in range(BEAMS):
        for cancel in (True, False):
            found = {name: snr_at(curves.get((name, beam, cancel), [])) for name in ("rtl", "float")}
            text = {name: "not crossed" if value is None else f"{value:.2f} dB"
                    for name, value in found.items()}
            gap = ""
            binding = beam in INNER and cancel
            if None not in found.values():
                difference = found["rtl"] - found["float"]
                gap = f"{difference:+.2f} dB"
                if binding and abs(difference) > LIMIT_DB:
                    gap += " EXCEEDS"
            say(f"{beam:4d} {'on' if cancel else 'off':>9}  {text['rtl']:>11}  "
                f"{text['float']:>11}  {gap}")
            if binding and (None in found.values() or abs(found["rtl"] - found["float"]) > LIMIT_DB):
                failed = True

    say("\nXTALK RTL FAILED" if failed else "\nXTALK RTL PASSED")
    if args.report:
        Path(args.report).write_text("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
