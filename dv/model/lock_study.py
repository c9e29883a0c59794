#!/usr/bin/env python3
import argparse
import json
from dataclasses import replace
from multiprocessing import Pool
from pathlib import Path

import numpy as np

import channel
import float_rx
import xtalk
from float_rx import ACQUIRE, TRACK

BEAM = 1
SKIP = 12000
SPLICE = 8000
EVENT_BIT = 22000
THRESHOLDS = (48, 64, 80, 96, 112, 128, 150, 160, 170)
DRIFTS = (0.0025, 0.005, 0.01, 0.02)


def inner_beam(path, snr, bits, osr, crosstalk=True, events=None):
    base = replace(channel.load_params(path), osr=osr, **(events or {}))
    params = xtalk.tracks_params(base, bits, snr, -16.0 if crosstalk else None)
    return channel.synthesize_tracks(params)[BEAM]


def head_beam(path, beam, snr, seed, without=None):
    """Beam of the case's own head, optionally without the crosstalk of one track."""
    params = replace(channel.load_params(path), snr_db=snr, seed=seed)
    case = channel.synthesize_tracks(params)[beam]
    if without is not None:
        term = case.crosstalk.pop(without)
        case.samples = case.samples - term
        case.clean = case.clean - term
    return case


def lanes_of(case, receiver):
    steady = replace(case.params, phase_jumps=[], rate_steps=[])
    coef = float_rx.design_preeq(steady, receiver)
    z, hold = float_rx.front(case, receiver, coef)
    return z, hold[:z.size], 2 if case.params.osr == 4 else 1


def slips(case, times, decimation, first):
    """Bit slips of the strobes from strobe first on. Each strobe is placed on the bit grid of
    the track, and a slip is counted when its offset from the strobe count moves by more than
    three quarters of a bit from the last whole value."""
    if times.size <= first:
        return 0, []
    grid = case.bit_time(np.arange(case.bits.size))
    position = np.interp(times[first:] * decimation, grid, np.arange(case.bits.size))
    offset = position - np.arange(first, times.size)
    level = round(float(np.median(offset[:200])))
    found = []
    for index, value in enumerate(offset):
        if abs(value - level) > 0.75:
            step = round(value - level)
            level += step
            found.append(int(position[index]))
    return len(found), found


def run_loop(case, settings, record=False, clean=None):
    receiver = xtalk.receiver_params(settings)
    z, hold, lanes = lanes_of(case, receiver)
    if clean is not None:
        # lock on the crosstalk-free copy of the track, then take the crosstalk on
        splice = int(case.bit_time(SPLICE)) // (case.params.osr // 4) // lanes * lanes
        z = np.concatenate((lanes_of(clean, receiver)[0][:splice], z[splice:]))
    crossings = [] if record else None
    _, times, _, lock, exits, entries = float_rx.recover_timing(z, receiver, hold, 0.0, lanes,
                                                                crossings)
    decimation = case.params.osr // 4
    grid = case.bit_time(np.arange(case.bits.size))

    def bit_of(strobe):
        return int(np.interp(times[strobe] * decimation, grid, np.arange(case.bits.size)))

    start = lock if lock >= 0 else times.size
    count, where = slips(case, times, decimation, start)
    late = sum(bit >= xtalk.SKIP for bit in where)
    return dict(lock=bit_of(entries[0]) if entries else None,
                entries=[bit_of(k) for k in entries], exits=[bit_of(k) for k in exits],
                slips=count, late_slips=late, slip_bits=where, crossings=crossings, lanes=lanes,
                decimation=decimation)


def sums(errors, shift):
    size = 1 << shift
    if errors.size < size:
        return np.zeros(0)
    return np.convolve(errors, np.ones(size), mode="valid")


def pass_rates(errors):
    """Fraction of used crossings at which the sum of the newest 2^shift errors lies inside
    2^shift times the threshold, by shift and threshold, with errors in samples and
    thresholds in units of 2^-7 sample."""
    return {shift: {thr: float(np.mean(np.abs(sums(errors, shift)) < thr / 128 * (1 << shift)))
                    for thr in THRESHOLDS}
            for shift in range(4)}


def wrap(errors, period=4.0):
    return (errors + period / 2) % period - period / 2


def study_point(point):
    """Phase errors of the inner beam with the loop held in ACQUIRE and in TRACK, and of an
    unlocked loop made from the TRACK errors by a steady phase drift. The loop locks on the
    crosstalk-free copy of the track first, because it can pull in on a wrong frequency under
    crosstalk."""
    case = inner_beam(point["case"], point["snr"], point["bits"], point["osr"])
    clean = inner_beam(point["case"], point["snr"], point["bits"], point["osr"], False)
    fixed = point["fixed"]
    out = dict(point)
    for name, settings in (("acquire", dict(fixed, ph_lock_thr=0)),
                           ("track", dict(fixed, ph_lock_thr=128, ph_exit_thr=256))):
        run = run_loop(case, settings, record=True, clean=clean)
        first = case.bit_time(SKIP) / run["decimation"] / run["lanes"]
        state = ACQUIRE if name == "acquire" else TRACK
        errors = np.array([e for s, word, e in run["crossings"] if s == state and word > first])
        words = np.array([word for s, word, _ in run["crossings"] if s == state and word > first])
        out[name] = dict(count=int(errors.size), slips=run["slips"], rates=pass_rates(errors),
                         rms=float(np.sqrt(np.mean(errors ** 2))) if errors.size else None)
        if name == "track":
            samples = words * run["lanes"]
            out["drift"] = {str(drift): pass_rates(wrap(errors + drift * samples))
                            for drift in DRIFTS}
    return out


def noise_rates(fixed):
    """Phase errors of the loop held in ACQUIRE on white noise after a 30 dB signal."""
    from tests.test_float_rx import locked_then_noise
    z, switch = locked_then_noise(bits=30000)
    crossings = []
    receiver = xtalk.receiver_params(dict(fixed, ph_lock_thr=0))
    float_rx.recover_timing(z, receiver, np.zeros(z.size, bool), 0.0, 2, crossings)
    errors = np.array([e for _, word, e in crossings if 2 * word > switch + 2000])
    return dict(count=int(errors.size), rates=pass_rates(errors),
                rms=float(np.sqrt(np.mean(errors ** 2))))


def lock_point(point):
    """TRACK entry, exits and slips of the closed loop with the given settings, and the exit
    after a forced loss of lock when the point carries one."""
    if "head" in point:
        case = head_beam(point["case"], point["head"], point["snr"], point["seed"],
                         point.get("without"))
    else:
        case = inner_beam(point["case"], point["snr"], point["bits"], point["osr"],
                          point.get("xtalk", True), point.get("events"))
    run = run_loop(case, point["settings"])
    run.pop("crossings")
    out = dict(point, **run)
    if point.get("events"):
        later = [bit for bit in run["exits"] if bit >= EVENT_BIT]
        out["exit_after"] = later[0] - EVENT_BIT if later else None
    return out


def noise_point(settings):
    from tests.test_float_rx import locked_then_noise
    z, switch = locked_then_noise(bits=30000)
    receiver = xtalk.receiver_params(settings)
    _, times, _, lock, exits, entries = float_rx.recover_timing(z, receiver,
                                                                np.zeros(z.size, bool), 0.0, 2)
    bit = lambda strobe: int(times[strobe] / 4)
    return dict(switch_bit=switch // 4, lock=bit(entries[0]) if entries else None,
                exits=[bit(k) for k in exits], entries=[bit(k) for k in entries])


def print_rates(label, rates):
    for shift, row in rates.items():
        print(f"  {label:26s} sum of {1 << shift}  " + "  ".join(f"{row[thr]:.3f}" for thr in THRESHOLDS))


def main():
    parser = argparse.ArgumentParser(description="averaged lock test of the floating-point "
                                                 "timing loop on the inner beam of the crosstalk "
                                                 "channel")
    parser.add_argument("case", help="single-track channel parameter file (JSON)")
    parser.add_argument("--snr", type=float, nargs="+", default=[15.0, 16.0, 17.0, 19.0, 21.0])
    parser.add_argument("--osr", type=int, nargs="+", default=[4, 8])
    parser.add_argument("--bits", type=int, default=60000)
    parser.add_argument("--rates", action="store_true",
                        help="pass rates of the loop held in each state, and of noise")
    parser.add_argument("--settings", default="{}",
                        help="JSON object of timing fields in register units for the closed loop")
    parser.add_argument("--losses", action="store_true",
                        help="also a half-bit jump and a 1.5 %% rate step at bit 22,000")
    parser.add_argument("--head", type=int,
                        help="run this beam of the case's own head instead of the inner beam "
                             "of the crosstalk study")
    parser.add_argument("--seeds", type=int, nargs="+", help="channel seeds of --head")
    parser.add_argument("--without", type=int,
                        help="track whose crosstalk is left out of the beam of --head")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", help="result file (JSON)")
    args = parser.parse_args()
    settings = json.loads(args.settings)
    fixed = {key: value for key, value in settings.items()
             if key not in ("ph_lock_thr", "ph_exit_thr", "ph_exit_shift")}
    results = {}

    with Pool(min(args.jobs, 3)) as pool:
        if args.rates:
            points = [dict(case=args.case, snr=snr, osr=osr, bits=args.bits, fixed=fixed)
                      for osr in args.osr for snr in args.snr]
            results["rates"] = pool.map(study_point, points, chunksize=1)
            results["noise"] = noise_rates(fixed)
            print("pass rates at thresholds " + " ".join(str(thr) for thr in THRESHOLDS))
            for r in results["rates"]:
                print(f"{r['osr']}x {r['snr']:4.1f} dB  acquire rms {r['acquire']['rms']:.3f}, "
                      f"slips {r['acquire']['slips']}  track rms {r['track']['rms']:.3f}, "
                      f"slips {r['track']['slips']}  ({r['track']['count']} crossings)")
                print_rates("held in ACQUIRE", r["acquire"]["rates"])
                print_rates("held in TRACK", r["track"]["rates"])
                for drift, rates in r["drift"].items():
                    print_rates(f"TRACK with drift {drift}", rates)
            print(f"noise  rms {results['noise']['rms']:.3f}  ({results['noise']['count']})")
            print_rates("held in ACQUIRE", results["noise"]["rates"])

        points = [dict(case=args.case, snr=snr, osr=osr, bits=args.bits, settings=settings)
                  for osr in args.osr for snr in args.snr]
        if args.head is not None:
            case = channel.load_params(args.case)
            points = [dict(case=args.case, snr=snr, osr=case.osr, bits=case.bits,
                           settings=settings, head=args.head, seed=seed, without=args.without)
                      for seed in args.seeds or [case.seed] for snr in args.snr]
        if args.losses:
            for osr in args.osr:
                for snr in (min(args.snr), max(args.snr)):
                    for events in ({"phase_jumps": [{"bit": EVENT_BIT, "fraction": 0.5}]},
                                   {"rate_steps": [{"bit": EVENT_BIT, "offset": -0.015}]}):
                        points.append(dict(case=args.case, snr=snr, osr=osr,
                                           bits=EVENT_BIT + 8000, settings=settings,
                                           events=events))
        results["loop"] = pool.map(lock_point, points, chunksize=1)
    results["noise_loop"] = noise_point(settings)

    print("settings " + json.dumps(settings))
    for r in results["loop"]:
        event = " " + json.dumps(r["events"]) if r.get("events") else ""
        head = (f"beam {r['head']} seed {r['seed']} " if "head" in r else "")
        print(f"{head}{r['osr']}x {r['snr']:4.1f} dB{event}  first TRACK at bit {r['lock']}  "
              f"entries {len(r['entries'])}  exits {len(r['exits'])}  slips {r['slips']} "
              f"({r['late_slips']} after bit {xtalk.SKIP})"
              + (f"  TRACK left {r['exit_after']} bits after the event" if r.get("events")
                 else ""))
    noise = results["noise_loop"]
    print(f"noise from bit {noise['switch_bit']}: TRACK at {noise['lock']}, exits "
          f"{noise['exits']}, entries {noise['entries']}")
    if args.out:
        Path(args.out).parent.mkdir(parents=True, exist_ok=True)
        with open(args.out, "w") as handle:
            json.dump(results, handle, indent=1)


if __name__ == "__main__":
    main()
