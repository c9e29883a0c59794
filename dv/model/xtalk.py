#!/usr/bin/env python3
import argparse
import json
import math
from dataclasses import replace
from multiprocessing import Pool
from pathlib import Path

import numpy as np

import channel
import float_rx
from bittrue.head_freq import HF_PULL_RESET, hf_cfg

BEAMS = 4
TRACK_RATES = [0.0008, -0.001, 0.0005, 0.001, -0.0006, 0.0009]
SKEWS = [[-6.3, 4.6], [-3.4, 7.7], [-7.6, 2.3], [5.2, -8.0]]
XTALK_WIDTH = 1.3
XTALK_SIGN = -1.0
SKIP = 6000
# timing settings of this channel in register units, thresholds in 2^-7 sample
LOCK_SETTINGS = dict(fd_win_shift=7, ph_lock_thr=160, ph_exit_thr=160, ph_exit_shift=7,
                     fd_grid_thr=144, kp_trk_shift=6, ki_trk_shift=14, reacq_level=0,
                     settle_en=1)
# shared pull-in of the head at the reset value of HF_PULL, with a shot's move limited to the
# pull-in range
PULL = hf_cfg(0, HF_PULL_RESET)
HEAD_SETTINGS = dict(aid_en=True, shot_blocks=PULL.blocks[:PULL.shots],
                     shot_results=PULL.shot_results, shot_clamp=True)
HEAD_TIMING = dict(fd_block_shift=PULL.blocks[0], fd_win_shift=PULL.win_shift)
REACQ_SHIFT = 4
REACQ_FROM = 20000
WINDOW = 4000
STEP = 1000


def receiver_params(settings):
    """Floating-point receiver with timing fields in register units: phase thresholds in
    2^-7 sample, the frequency lock threshold in 2^-13 sample per bit, the settle threshold
    in 32 NCO LSB."""
    fields = dict(settings)
    fields.pop("reacq_level", None)
    if "settle_en" in fields:
        fields["settle_en"] = bool(fields["settle_en"])
    for name in ("ph_lock_thr", "ph_exit_thr", "fd_grid_thr"):
        if name in fields:
            fields[name] = fields[name] / 128
    if "fd_lock_thr" in fields:
        fields["fd_lock_thr"] = fields["fd_lock_thr"] / 2 ** 13
    if "settle_thr" in fields:
        fields["settle_thr"] = fields["settle_thr"] * 32 / 2 ** 21
    return float_rx.ReceiverParams(**fields)


def tracks_params(case, bits, snr, xtalk_db):
    return replace(case, bits=bits, snr_db=snr, tracks=BEAMS, track_rates=TRACK_RATES,
                   xtalk_db=xtalk_db, xtalk_skew=SKEWS, xtalk_width=XTALK_WIDTH,
                   xtalk_sign=XTALK_SIGN)


def converged_bit(residual):
    """End of the first window of WINDOW strobes after which no window's mean residual power
    lies more than 1 dB above the mean of the last half of the run."""
    final = np.mean(residual[residual.size // 2:] ** 2)
    power = np.array([np.mean(residual[start:start + WINDOW] ** 2)
                      for start in range(0, residual.size - WINDOW, STEP)])
    above = np.flatnonzero(power > final * 10.0 ** 0.1)
    first = 0 if above.size == 0 else above[-1] + 1
    return int(first * STEP + WINDOW), float(10.0 * math.log10(final))


def reacquisition_average(errors, level):
    """Largest short average of the LMS error magnitude from REACQ_FROM on, in quarters of an
    LSB as reacq_level, and the number of times it reaches level (none when level is 0). The
    average is not restarted, as it would be at every span the level opens."""
    magnitude = np.minimum(np.abs(np.asarray(errors[REACQ_FROM:])), 63.0)
    if magnitude.size == 0:
        return None, 0
    average = 0.0
    highest = 0.0
    openings = 0
    above = False
    for value in magnitude:
        average += value - average / (1 << REACQ_SHIFT)
        # the average holds 16 times the mean, the level is in quarters of an LSB
        quarters = average / 4.0
        highest = max(highest, quarters)
        openings += level and quarters >= level and not above
        above = quarters >= level
    return float(highest), int(openings)


def run_point(point):
    case = channel.load_params(point["case"])
    params = tracks_params(case, point["bits"], point["snr"], point["xtalk_db"])
    cases = channel.synthesize_tracks(params)
    beam = point["beam"]
    lock = point["lock"]
    receiver = replace(receiver_params(lock), xtc_taps=point["taps"], xtc_mu=point["mu"])
    neighbours = None
    if point["cancel"]:
        neighbours = [cases[other] if 0 <= other < BEAMS else None for other in (beam - 1, beam + 1)]
        receiver = replace(receiver, xtc_skew=tuple(round(skew) for skew in SKEWS[beam]))
    timing = None
    if point["oracle"] and point["xtalk_db"] is not None:
        timing = channel.synthesize_tracks(replace(params, xtalk_db=None))[beam]
    recovered = None
    out_head = None
    if point.get("aid") and timing is None:
        # every beam of the head runs its own loop in step with the head frequency unit
        import head_freq

        coef = float_rx.design_preeq(cases[beam].params, receiver)
        receiver = replace(receiver, preeq_coef=coef)
        head = replace(receiver, **{key: value for key, value in HEAD_TIMING.items()})
        run = head_freq.run_head(cases, head, head_freq.HeadSettings(**HEAD_SETTINGS), coef)
        recovered = run["results"][beam]
        provisional = [e["value"] for e in run["unit"].events if e["kind"] == "provisional"]
        if provisional:
            out_head = [case.samples_per_bit / (4.0 + provisional[0]) - 1.0 for case in cases]
    errors_seen = []
    result = float_rx.receive(cases[beam], receiver, neighbours, timing, errors_seen, recovered)
    errors, total, slips = float_rx.count_errors(cases[beam].bits, result.bits,
                                                 max(SKIP, result.lock_strobe + 2000))
    out = dict(point, errors=errors, counted=total, ber=errors / total if total else float("nan"),
               slips=slips, lock_strobe=result.lock_strobe, exits=len(result.track_exits),
               head_error=out_head)
    out["reacq_max"], out["reacq_openings"] = reacquisition_average(errors_seen,
                                                                     lock["reacq_level"])
    if result.residual is not None:
        settled, final_db = converged_bit(result.residual)
        out.update(converged=settled, residual_db=final_db)
    if result.xtc_coef:
        out["coef"] = [np.round(coef, 4).tolist() for coef in result.xtc_coef]
    return out


def crossing(points):
    """SNR at BER 1e-3, interpolated in log BER between the points that enclose it."""
    ordered = sorted((p["snr"], p["ber"]) for p in points)
    for (snr_low, ber_low), (snr_high, ber_high) in zip(ordered, ordered[1:]):
        if ber_low >= 1e-3 > ber_high and ber_high > 0:
            fraction = (math.log10(ber_low) + 3.0) / (math.log10(ber_low) - math.log10(ber_high))
            return snr_low + fraction * (snr_high - snr_low)
    return None


def configurations(taps_list):
    yield "inner, no crosstalk", dict(beam=1, xtalk_db=None, cancel=False, taps=5)
    yield "inner, canceller off", dict(beam=1, xtalk_db=-16.0, cancel=False, taps=5)
    for taps in taps_list:
        yield f"inner, canceller T={taps}", dict(beam=1, xtalk_db=-16.0, cancel=True, taps=taps)
    for beam in (0, BEAMS - 1):
        yield f"beam {beam}, canceller off", dict(beam=beam, xtalk_db=-16.0, cancel=False, taps=5)
        yield f"beam {beam}, canceller T=5", dict(beam=beam, xtalk_db=-16.0, cancel=True, taps=5)


def verdicts(results, taps_list):
    """Requirement figures of the run, each as (text, met)."""
    found = {}
    for name, _ in configurations(taps_list):
        found[name] = crossing([r for r in results if r["name"] == name])
    reference = found["inner, no crosstalk"]
    out = []
    for taps in taps_list:
        own = found[f"inner, canceller T={taps}"]
        if reference is None or own is None:
            out.append((f"inner beam T={taps}: SNR at 1e-3 not found, gap unknown", False))
        else:
            gap = own - reference
            out.append((f"inner beam T={taps}: {own:.2f} dB against {reference:.2f} dB without "
                        f"crosstalk, gap {gap:+.2f} dB (limit 0.5 dB)", gap <= 0.5))
    settled = [r["converged"] for r in results if r["cancel"] and r["beam"] == 1]
    if settled:
        worst = max(settled)
        out.append((f"inner beam taps settled by bit {worst} at the latest (limit 20,000)",
                    worst <= 20000))
    crosstalk = [r for r in results if r["xtalk_db"] is not None]
    slips = sum(r["slips"] for r in crosstalk)
    exits = sum(r["exits"] for r in crosstalk)
    unlocked = sum(r["lock_strobe"] < 0 for r in crosstalk)
    out.append((f"with crosstalk: {slips} slips, {exits} exits from TRACK, {unlocked} points "
                f"without lock over {len(crosstalk)} points (limit none)",
                slips == 0 and exits == 0 and unlocked == 0))
    return out


def main():
    parser = argparse.ArgumentParser(description="crosstalk canceller of the floating-point receiver")
    parser.add_argument("case", help="single-track channel parameter file (JSON)")
    parser.add_argument("--snr", type=float, nargs="+",
                        default=[15.0, 16.0, 17.0, 18.0, 19.0, 20.0, 21.0])
    parser.add_argument("--bits", type=int, default=210000)
    parser.add_argument("--taps", type=int, nargs="+", default=[5])
    parser.add_argument("--mu", type=float, default=float_rx.ReceiverParams.xtc_mu)
    parser.add_argument("--lock", default=json.dumps(LOCK_SETTINGS),
                        help="JSON object of timing settings in register units")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--oracle", action="store_true",
                        help="diagnostic only: strobe instants from the crosstalk-free copy of "
                             "each beam")
    parser.add_argument("--no-aid", action="store_true",
                        help="every beam on its own loop alone, without the head frequency")
    parser.add_argument("--out", help="result file (JSON)")
    args = parser.parse_args()
    lock = dict(LOCK_SETTINGS, **json.loads(args.lock))

    points = []
    for name, config in configurations(args.taps):
        for snr in args.snr:
            points.append(dict(config, name=name, snr=snr, case=args.case, bits=args.bits,
                               mu=args.mu, oracle=args.oracle, lock=lock, aid=not args.no_aid))
    with Pool(min(args.jobs, 3)) as pool:
        results = pool.map(run_point, points, chunksize=1)

    if args.oracle:
        print("DIAGNOSTIC: strobes from a crosstalk-free copy of each track, not the beams' own "
              "timing loops; no requirement is judged")
    print("lock settings: " + ", ".join(f"{key} {value}" for key, value in lock.items()))
    print("head frequency: " + ("off, every beam alone" if args.no_aid or args.oracle else
                                "aiding on, " + ", ".join(f"{key} {value}" for key, value in
                                              dict(HEAD_SETTINGS, **HEAD_TIMING).items())))
    for name, _ in configurations(args.taps):
        rows = [r for r in results if r["name"] == name]
        found = crossing(rows)
        print(f"{name}: SNR at 1e-3 " + (f"{found:.2f} dB" if found is not None else "not crossed"))
        for r in rows:
            line = (f"  snr {r['snr']:5.2f}  ber {r['ber']:.3e}  errors {r['errors']}  "
                    f"bits {r['counted']}  slips {r['slips']}  exits {r['exits']}  "
                    f"lock {r['lock_strobe']}")
            if "residual_db" in r:
                line += f"  residual {r['residual_db']:.1f} dB"
            if r["cancel"]:
                line += f"  settled by bit {r['converged']}"
            if r.get("head_error"):
                line += "  H off " + "/".join(f"{100 * e:+.2f}" for e in r["head_error"]) + " %"
            if r["reacq_max"] is not None:
                line += (f"  error average max {r['reacq_max']:.1f}, "
                         f"{r['reacq_openings']} at reacq_level")
            print(line)
    status = 0
    if not args.oracle:
        for text, met in verdicts(results, args.taps):
            print(("met     " if met else "MISSED  ") + text)
            status |= not met
    if args.out:
        Path(args.out).parent.mkdir(parents=True, exist_ok=True)
        with open(args.out, "w") as handle:
            json.dump(results, handle, indent=1)
    return status


if __name__ == "__main__":
    raise SystemExit(main())
