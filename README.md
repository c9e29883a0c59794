# Novelda-RDC

Novelda-RDC is an all-digital PRML read channel for optical archive drives. Each beam takes two
8-bit ADC samples per 600 MHz clock, closes the gain, offset and timing loops digitally, equalizes,
detects with a soft-output Viterbi detector and writes framed beats of channel bits, 6-bit LLRs and
erasure flags to an AXI4-Stream for the drive's LDPC decoder. Registers sit on a 32-bit APB4 slave
with one interrupt. Two builds share one core: `nrc_rdc1` with one beam and `nrc_rdc4` with four.

```
                     +----------------------------- nrc_beam (one per beam) ------------------------------+
  adc_i[1:0] ------->| ADC reg --+--> nrc_preeq --+--> nrc_nco --> nrc_interp --> nrc_posteq --> nrc_viterbi |
                     |           |   17/33 taps   |        ^                        ^    |          |        |
                     |           |                +--> nrc_timing                   |    +--- tentative bits  |
                     |           v                                                   |               |        |
  gain, offset,  <---| nrc_fe_ctrl (trackers, gain and offset loops, defects, holds)  |           nrc_sova     |
  cutoff, defect     |                                                               |               |        |
                     |                       AXI4-Stream <-- nrc_outbuf <-- nrc_framer <-------------+        |
                     +--------------------------------------------------------------------------------------+
  APB4 (pclk_i) <--> nrc_apb_bridge <==> nrc_regbank (clk_i) <==> settings and status of every beam ; irq_o
```

## Features

- PR(3,4,4,3) and other symmetric 4- or 5-tap integer targets, minimum run 2 or 3.
- Oversampled digital pre-equalizer with 34 Booth multipliers and two Wallace trees: 17 taps on
  both samples at 4x, 33 taps at one output per cycle at 8x, double-buffered coefficient banks
  and a cutoff-code swap that waits for the AFE latency.
- Cubic Farrow interpolator driven by a 24-bit NCO, with a zero-crossing phase detector on the
  oversampled data, run-length frequency pull-in and a second-order loop that coasts during
  defects on a frequency measured from its own strobes.
- Gain and offset loops to 8-bit DAC codes over a 26 dB VGA range, dropout and off-track
  detection on a bit-averaged input-referred amplitude with programmable no-signal levels, and
  snapshot restore of every loop on a defect.
- 11-tap LMS post-equalizer fed by tentative decisions at depth 8.
- Radix-4 Viterbi detector with a two-cycle ACS at one bit per cycle, modulo path metrics, and a
  register-exchange SOVA with a run-length guard, at a constant detection latency. Bits are
  erased over defect spans, over fades that weaken the signal while the loops stay locked
  (judged on the gain code and the LMS error), and over the spans in which the loops acquire
  lock again after a fade or a loss of phase lock.
- Sync detection with window, flywheel and slip handling, fixed-length frames, and a two-frame
  output buffer that flags overflow in band.
- Every beam stays idle after reset until firmware sets its enable.

The specification is [doc/interface.rst](doc/interface.rst), with one document per unit under
[doc/units](doc/units). The plan's review is [doc/design_review.rst](doc/design_review.rst), the
top-level test plan [doc/test_plan.rst](doc/test_plan.rst), and everything that fails, is missed
or is not built yet is listed in [doc/known_issues.rst](doc/known_issues.rst).

## Repository

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog, one folder per unit group, file lists `rtl/nrc_rdc1.f` and `rtl/nrc_rdc4.f` |
| `dv/` | unit testbenches (`dv/unit`), top-level testbenches (`dv/top`, `dv/top4`), RTL accuracy run (`dv/accuracy`), gate-level check (`dv/gate`), proofs (`dv/formal`), mutants (`dv/mutants`), Python models (`dv/model`), test inputs (`dv/tests`) |
| `doc/` | specification, unit documents, review, test plan, proofs, mutants, coverage, known issues |
| `syn/` | OpenROAD flow configuration, constraints and report check for ASAP7 |
| `sw/include/nrc_regs.h` | register header for software |

## Running

The tools are Verilator 5, slang, Yosys with `read_slang`, Verible, SymbiYosys with yices and
ABC, eqy, Python 3 with NumPy, SciPy and pytest, and for `make synth`, `make pnr` and `make gate`
the OpenROAD flow scripts with the ASAP7 platform and Icarus Verilog. The test command, as CI
runs it through `.ci/run`, is

```
make -k lint elab test coverage formal mutants
```

`.ci/run` starts the mutants niced in the background, where they use the cores that the other
targets leave idle, and prints the wall time of each target.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, Verible format check |
| `make elab` | Yosys reads each build and fails on a latch, combinational loop, undriven or multiply driven net, or a signal its front end ties to x |
| `make test` | every unit and top-level test on fixed seeds with assertions on, from one coverage build per testbench, with the bit-true replay of every beam of both builds, and the model self-checks |
| `make coverage` | line, branch and cover-point coverage from the data of the last `make test` (no test run) |
| `make formal` | the SymbiYosys proofs, side by side |
| `make mutants` | every row of the mutant table against its catching test, an eqy proof or a sequential miter proof |
| `make campaign` | 200 seeded dropouts on the `nrc_rdc1` RTL (`CAMPAIGN_MODE=8x` for 8x), outside CI |
| `make acquire` | first sync from +-2 % and random phase on `nrc_rdc1` at 4x and 8x and `nrc_rdc4` under calibration, 20 seeds each, outside CI |
| `make accuracy` | the `nrc_rdc1` RTL and the floating-point receiver on the same channel waveforms, gap at BER 1e-3, outside CI |
| `make xtalk` | the floating-point receiver of `nrc_rdc4` on four tracks with each neighbour at -16 dB, canceller off and on, outside CI |
| `make xtalk-rtl` | the `nrc_rdc4` RTL and the floating-point receiver on the same four-track waveforms, canceller off and on, gap at BER 1e-3 of the inner beams, slips, exits from `TRACK` and tap settling, outside CI |
| `make synth` | synthesis on ASAP7 and slow-corner timing of `SYN_TOP` (default `nrc_rdc1`) |
| `make pnr UNIT=<module>` | place and route of one unit with the stock flow, WC and BC sign-off and a report check (`UNIT_LIST=rtl/nrc_rdc4.f` for a unit of `nrc_rdc4` only) |
| `make gate` | the synthesized `nrc_rdc1` netlist: set and reset ties and the two cell models of `DFFASRHQNx1`, reset from X, control outputs and register reads in Icarus, then `top/read_4x` against the bit-true model in Verilator (`GATE_FAULT=<name>` runs it on a copy with one planted fault) |
| `make gate-faults` | each planted fault of `dv/gate/faults.tsv` on its own copy of the netlist, every one must fail `make gate` in the check its row names |

## Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| timing-loop latency, ADC port to the first change of the NCO phase or mu | at most 12 cycles | 11 cycles worst case, 4x and 8x, 0 and +-2 % offset, every strobe alignment | `make test` (`top/timing_latency_*`) |
| detection latency | constant, at most 96 bits | `nrc_rdc1` 64 strobes and `nrc_rdc4` with the canceller 82 strobes, each constant at 4x and 8x and equal to `BUILD.detect_latency` | `make test` (`top/detect_latency_4x`, `_8x`, `top4/xtc_detect_latency_4x`, `_8x`) |
| first sync from +-2 % offset and random phase | within 3,000 bits | worst first sync at bit 2,489 on `nrc_rdc1` over 20 seeds each at +2 % and -2 % at 4x and 8x (worst 2,316 and 2,448 at 4x, 2,489 and 2,357 at 8x) and at bit 2,027 over 40 beams at each offset on `nrc_rdc4` under calibration, with no beam failed by the calibration sequencer, on the current design with the `TIM_TRACK` fields and the grid-confirmed span end. The release 1.0 run, on the design before the fade flag and the registered preset read, gave bit 2,489 as the worst of the same cases. At 20 dB with a pre-equalizer bank designed for the channel, phase lock came at bits 443 to 716 and every first sync at the mark at bit 960 in 20 runs at 4x and 8x and +-2 % (the pass-through reset bank does not lock at 8x and 20 dB, see the known issues) | `make acquire`, `make test` (`top/acq20_*`) |
| dropout recovery, 200 dropouts of 200 to 5,000 bits to 10 %, 26 dB | 95 % within 100 bits, no slip | 199 of 200 (99.5 %) at 4x and 197 of 200 (98.5 %) at 8x, offsets across +-2 %, on the current design with the `TIM_TRACK` fields and the grid-confirmed span end. The release 1.0 run, on the design before the fade flag and the registered preset read, gave the same counts and the same misses, which are listed in the known issues | `make campaign`, `make campaign CAMPAIGN_MODE=8x` |
| bit-true RTL against the floating-point model at BER 1e-3 | within 0.3 dB | 4x: RTL 15.22 dB against 15.21 dB (+0.01 dB, and +0.23 dB at 1e-4). 8x: RTL 15.17 dB against 15.11 dB (+0.06 dB, and +0.04 dB at 1e-4). 205,824 or 205,952 counted bits per point from 15 to 18 dB and no slip, on the current design with the `TIM_TRACK` fields and the grid-confirmed span end. The release 1.0 run, on the design before the fade flag and the registered preset read, gave the same crossings | `make accuracy ACCURACY_SNR="15 16 17 18"` |
| errors left unerased in a fade to 40 % | no two within 64 bits, from the start of the fade to 1,000 bits after it (specification) | met by `top/fade_8x`, `top/fade_4x`, `top/fade_slow_20db`, `top/fade_slow_20db_8x`, `top/fade_slow_minus2`, `top/fade_edge_20db` and the fade cases on two further channel seeds at each ratio; missed by `top/fade_slow_plus2` (4x, 20 dB, +2 %, three errors within 93 bits after phase lock returns) and `top/fade_8x_20db` (8x, 20 dB, two errors 30 bits apart before off-track is flagged), after two designs of the erasure (known issues); since release 1.0 `top/fade_slow_plus2` passes, with reacquisition spans that end only on a mark accepted after the loops lock | `make test` |
| clock on ASAP7 | 600 MHz, slow and fast corners, after routing | routed with no DRC violation and no negative setup or hold slack at WC and BC for every unit laid out (table below), `nrc_regbank` with two beams and the canceller decode; after synthesis of the current design `nrc_rdc1` has 257,936 cells and worst slack +214.5 ps and `nrc_rdc4` with its four cancellers 1,162,731 cells and +203.3 ps (905,455 cells and +188.2 ps before the cancellers), at the slow corner; the canceller's largest store is its error-latency store of 32 entries, about 1,000 bits, so no array over 4,096 bits is left in flops | `make pnr`, `make synth` |
| gate-level check | netlist passes one top-level test, outputs known from X | on the netlist of the current design (257,936 cells), from X in Icarus every control output is known after reset and ID and 26 global registers read their header values, every `DFFASRHQNx1` flip-flop has set or reset tied high (18,232 instances), and `top/read_4x` on the netlist flattened into the ASAP7 Liberty cell functions passes its bit-true compare (717 beats, every bit, LLR and flag equal to the model), in a 45 min 43 s build and run at 11.0 GB peak; the earlier netlist failed the compare by LLRs off by 1 to 4, from post-equalizer registers that the synthesis front end tied to x (review row DR-32); `make gate-faults` on this netlist: both planted faults fail `make gate` in the check their rows name (`frame_len_reset` by the Icarus register check, `llr_inverted` by `top/read_4x`, LLR -32 at beat 0) | `make gate`, `make gate-faults` |
| CI time | half an hour on 8 cores, within 120 minutes on 2 cores | on a clean clone of the tree at "Take the writable bits of TIM_TRACK in the canceller audit test..." (empty HOME), 8 cores shared with a 32,686-cell layout for most of the run: lint and elab 59 s, test 2,070 s (644 tests: 640 passed, 4 known failures), coverage 10 s, formal 846 s, all passing; the mutants step, run beside them, had 28 of 44 rows decided after 54 min (24 killed, 4 proved equivalent, none survived) when this row was written, and its end and the total time were not recorded; the run before it on the same design failed only `top4/audit_cal_writes`, whose expected `TIM_TRACK` mask predated `reacq_confirm`; the quiet-machine figure of the earlier tree was 33 min 37 s, and 59 min 34 s on 2 cores (`taskset`) on an earlier tree with fewer tests; neither was measured on this tree | `.ci/run` |
| coverage | 90 % of lines and branches, every cover point | 99.8 % of lines (2,325 of 2,329), 99.7 % of branches (1,977 of 1,983), 34 of 34 cover points (14 on the canceller's rules), with every exclusion of the coverage document; `nrc_xtc` 99.1 % of lines and 99.1 % of branches; not reached: two post-equalizer lines, two lines and two branches of the canceller's output saturation function (arms that end in a `return`, which Verilator does not count, although `xtc/model_full_range-1_mu-0_leak-0_writes-300_gaps-1` requires outputs at both rails), and one packer queue arm | `make coverage` |
| formal | proofs first | every proof passes, `hold_timing` with the new lock fields free, `hold_xtc` (post-equalizer and canceller frozen through a hold, one snapshot) and `detect_xtc` (one bit per strobe at 82 strobes through the canceller), `xtc_rules_inactive0` and `_inactive1` (a neighbour that is never active adds nothing, by induction in 39 and 15 s under load), all unbounded except `apb_reset` (bounded at 52 steps, past the 50 steps of its reset-epoch case), 846 s in the `.ci/run` above, beside a layout | `make formal` |
| mutants | every planted fault caught, at most two waived | 38 killed, 4 proved equivalent (m01 and m35 by eqy, m32 and m36 by the sequential miter of `dv/mutants/miter` at 3 taps), 2 waived (m16, m29) and 0 open of 44 deliberate test bugs, 8 of them (m31 to m38) on `nrc_xtc` and 6 (m39 to m44) on the lock entry, exit and off-grid lines of `nrc_timing`, half in control logic, from the runs of each row by `dv/mutants/run.py`; in the `.ci/run` above 28 rows had been decided as before when the row was written | `make mutants` |

Unit layouts with `make pnr`, 600 MHz on `clk_i` and 100 MHz on `pclk_i`. The soft-output
path memory and the post-equalizer are past 40,000 cells each at full size, so they run at a
reduced size through a parameter: `nrc_sova_memory` with `UNIT_PARAMS="DEPTH 16"` and
`nrc_posteq` with `UNIT_PARAMS="TAPS 3"`, and `nrc_xtc` (past 40,000 cells even then) with `UNIT_PARAMS="TAPS 3"`. `nrc_viterbi_acs`, `nrc_regbank` and `nrc_outbuf`
are laid out at 25 % core utilization instead of 40 %, because of their port count or the
output buffer memory. The layouts of `nrc_qmon`, `nrc_framer`, `nrc_fe_ctrl` and `nrc_posteq`
are of the release 1.0 design, and `nrc_posteq` was not laid out again after the canceller's
error was brought in. `nrc_regbank` was laid out with two beams and the canceller decode of
`nrc_rdc4`, so that every neighbour case of the beam window is present. The earlier
`nrc_posteq` layout (9,627 cells, +576.0 ps) was of a netlist that had lost its last tap to the
fault of review row DR-32. `nrc_beam`, with the reacquisition and fade flags,
and the soft-output unit around the path memory are covered by `make synth` only.

| unit | size | cells | WC setup WNS | BC hold WNS | router DRC | state |
|---|---|---|---|---|---|---|
| `nrc_nco` | full | 967 | +269.6 ps | +45.1 ps | 0 | pass |
| `nrc_timing` | full | 11,607 | +146.6 ps | +37.8 ps | 0 | pass, with the exit threshold, ceiling and off-grid fields of `TIM_TRACK` (release 1.0: 11,309 cells, +162.2 ps, +37.1 ps) |
| `nrc_interp` | full | 5,365 | +193.4 ps | +27.9 ps | 0 | pass |
| `nrc_apb_bridge` | full | 342 | +6,683.1 ps | +27.7 ps | 0 | pass |
| `nrc_fe_ctrl` | full | 8,930 | +148.6 ps | +36.0 ps | 0 | pass |
| `nrc_viterbi_acs` | full | 12,975 | +472.9 ps | +38.4 ps | 0 | pass |
| `nrc_apb_receiver` | full | 375 | +907.8 ps | +30.7 ps | 0 | pass |
| `nrc_calseq` | full | 3,635 | +17.7 ps | +37.5 ps | 0 | pass, with the canceller enables and the read-ahead of the preset table, worst path from the `cfg_i` port through the next state to the `xtc_set_o` port (release 1.0: 3,606 cells, +374.2 ps, +35.8 ps) |
| `nrc_framer` | full | 6,038 | +413.1 ps | +25.2 ps | 0 | pass |
| `nrc_qmon` | full | 13,472 | +41.1 ps | +35.9 ps | 0 | pass |
| `nrc_outbuf` | full | 9,890 | +493.7 ps | +8.4 ps | 0 | pass |
| `nrc_posteq` | TAPS 3 | 16,111 | +354.0 ps | +23.6 ps | 0 | pass |
| `nrc_preeq` | full | 26,721 | +188.8 ps | +23.7 ps | 0 | pass |
| `nrc_sova_memory` | DEPTH 16 | 26,249 | +461.8 ps | +35.8 ps | 0 | pass |
| `nrc_regbank` | 2 beams with the canceller decode | 32,686 | +58.5 ps | +32.4 ps | 0 | pass, `UNIT_PARAMS="NUM_BEAMS 2 XTC_EN 1"`, `UNIT_LIST=rtl/nrc_rdc4.f`, on the design before `TIM_TRACK.reacq_confirm` (one more register bit); its third layout, one beam with `TIM_TRACK` and no canceller: 28,078 cells, +33.2 ps, +32.2 ps (the first layout missed WC setup by 83.6 ps on the preset table read, since registered) |
| `nrc_xtc` | TAPS 3 | 45,522 | +196.3 ps | +21.8 ps | 0 | pass, two neighbours with their interpolators, `UNIT_LIST=rtl/nrc_rdc4.f` |

## Release

This is release 1.0. Every feature of the first release is built and tested at the top level,
CI runs all six targets, the synthesized `nrc_rdc1` passes its gate-level check, and no known
data corruption or hang remains. The acquisition, dropout recovery and accuracy rows above were
measured again on the current design and give the release 1.0 figure of each beside the new
one. The other rows are the release 1.0 figures unless they name a later tree. What is
missed or not measured is listed in [doc/known_issues.rst](doc/known_issues.rst), chiefly:

- The rule for errors left unerased in a fade is missed at two of its conditions after two
  designs of the erasure: `top/fade_slow_plus2` (4x, 20 dB, +2 %, three errors after phase
  lock returns) and `top/fade_8x_20db` (8x, 20 dB, two errors 30 bits apart before off-track is
  flagged). These are channel errors with their LLRs, not corrupted data.
- Since the release, `make gate-faults` has passed on the release netlist, and `nrc_regbank`
  has been laid out again with the fade fields of `SOVA` and `TIM_TRACK`, and then with two
  beams and the canceller decode.


## Inter-track crosstalk canceller (later work)

The canceller `nrc_xtc` of `nrc_rdc4` is specified in [doc/units/xtc.rst](doc/units/xtc.rst)
and in the canceller rows of the beam window. Every beam of `nrc_rdc4` holds a canceller between
the post-equalizer and the detector. The beams exchange their pre-equalized lanes through
registers, each canceller forms its references with two interpolators driven by its own beam's
strobes, the post-equalizer adapts from the canceller's error, and the detector counts its
strobes on the canceller's ticks, so `nrc_rdc4` has a constant detection latency of 82 strobes
(`BUILD.detect_latency`). The canceller registers are decoded in every beam window, and the
calibration sequencer holds the cancellers off during a run and switches them on at its end.
The bit-true model of `nrc_rdc4` has the canceller, and the replay of every beam stays exact in
every top-level test. `nrc_rdc1` has no canceller and is unchanged.

Each beam's timing loop must hold lock on its uncancelled signal, because the canceller learns
only on correct strobes. `TIM_TRACK` gives the exit from `TRACK` its own threshold and a
ceiling of up to 1,023 crossings, the frequency detector's off-grid test its own threshold, and
a reacquisition span that opens on a high LMS error. `TRACK` is entered with the counter at
its ceiling, and a reacquisition span now ends only when the framer has accepted a mark after
the loops lock, so a stream that slipped a bit is erased up to the mark that shows it. The
reset values keep the loop of `nrc_rdc1` as it was. The settings for the crosstalk channel and
what was measured to choose them are in [doc/units/timing.rst](doc/units/timing.rst), section
Lock under crosstalk. On the crosstalk channel the loop still slips, and neither a lock
threshold (one error or the sum of the newest 2^k) nor, at 15 to 16 dB, an error level separates a
locked beam from a mistimed one, so several figures below are missed (see the known issues). A
lock test on the mean of the newest few errors was studied as a second attempt and not built,
because under crosstalk the error of a locked loop is almost as wide as that of an unlocked one.
`nrc_rdc4` with its cancellers is synthesized and timed at the slow corner, `nrc_xtc` is laid
out at three taps, the hold and one-bit-per-strobe proofs run through the canceller, the rule for an inactive
neighbour is proved, the canceller's unit model tests run at 3, 5 and 7 taps, and the mutant
table has rows on `nrc_xtc` and on the lock logic of `nrc_timing`. `TIM_TRACK.reacq_confirm`
lets a reacquisition span end only at a mark found in its window with no slip, for a loop that
may declare lock on a wrong frequency.

| figure | requirement | measured | make target |
|---|---|---|---|
| inner beam, each neighbour at -16 dB, BER 1e-3 with the canceller | within 0.5 dB of the channel without crosstalk | missed: floating-point receiver on each beam's own timing loop with the crosstalk lock settings, 16.76 dB against 15.17 dB without crosstalk (+1.59 dB; best earlier value +0.90 dB), about 203,800 counted bits per point, T = 5; slips at 15 to 17 dB; outer beams do not reach 1e-3 in 15 to 21 dB (best 1.35e-3); the bit-true RTL of `nrc_rdc4` on the same channel: beam 1 16.15 dB (+0.98 dB), beam 2 15.91 dB (+0.74 dB) | `make xtalk XTALK_JOBS=3`, `make xtalk-rtl XTALK_JOBS=4` |
| taps converge from zero | within 20,000 bits | missed: inner beam 5,000 to 12,000 bits at 16 to 21 dB and 202,000 at 15 dB in the floating-point receiver; beam 0 4,000; beam 3 does not settle by the criterion at 15 to 20 dB; in the RTL the inner beams settle by bits 6,040 to 8,020 where no slip follows, and by 25,030 on beam 2 at 17 dB; `top4/xtc_converge` (26 dB) converges but fails on 14 slips of beam 3, which leaves `PULL_IN` 0.31 % off and enters `TRACK` 0.61 % off in the bit-true replay | `make xtalk XTALK_JOBS=3`, `make xtalk-rtl XTALK_JOBS=4`, `make test` |
| no slip and no exit from `TRACK`, 15 to 21 dB, canceller off and on | none in 2x10^5 bits per point | missed: 114 slips and 42 exits over 42 points of three beams (before: 270 and 92) | `make xtalk XTALK_JOBS=3` |
| every beam of `nrc_rdc4` in `TRACK` and at first sync under calibration, +-2 %, 4x and 8x, 15 and 26 dB | within 3,000 bits | missed at 15 dB: with the crosstalk settings `TRACK` comes at bits 1,627 to 2,935 on beams 0 to 2 and never on beam 3, and the sequencer fails every beam at bit 904 (first attempt, thresholds 170: bits 1,253 to 1,927); 8x, -2 %, 26 dB passes on its suite seed and fails on channel seeds 2 and 4. Over 20 seeds of the eight cases, 391 of 640 beams reached `TRACK` and their first frame within 3,000 bits (122 of 320 at 15 dB and 269 of 320 at 26 dB), one run of 160 passed every check, and the bit-true replay agreed in every run, so `make acquire` reports a failure. The grid ran with the earlier crosstalk settings (thresholds 170, ceiling 63, off-grid 160) and before the canceller's reference line took in the post-equalizer centre tap | `make test` (`top4/xtalk_acq_*`), `make acquire` |
| forced loss of lock, no unerased error to the end of the span, exit from `TRACK` within the stated span | as stated | met at 26 dB on the suite's channel seeds: `nrc_rdc1` with `reacq_level` 34 (`reacq_confirm` 0), half-bit jumps and 1.5 % bit-rate steps at 4x and 8x pass, the steps erasing 3,860 and 1,068 bits (at level 40 they left 26 and 5 unerased errors); `nrc_rdc4` with crosstalk, `reacq_level` 32 written after the canceller has converged and `reacq_confirm` set, so that a span ends only at a mark found in its window with no slip, the half-bit jump and the bit-rate step pass, the step erasing 12,937 bits (before `reacq_confirm`: 29 unerased errors); exits within the span; not met on further seeds (rdc4 step on channel seed 2: 4 unerased errors before the level is reached, 17 after the span) and at low SNR, and `reacq_confirm` erases the realigned frame whole (known issues) | `make test` (`top/lock_loss_*`, `top4/lock_loss_*`) |
| bit-true RTL against the floating-point receiver with the canceller | within 0.3 dB | beam 1 met: RTL 16.15 dB against 16.16 dB (-0.02 dB); beam 2 missed in the RTL's favour: 15.91 dB against 16.48 dB (-0.57 dB), the floating-point loop slipped 18 times at 16 dB; points where neither slips agree within 0.07 dB and at beam 2, 18 dB within 0.32 dB; about 206,000 counted bits per point, 15 to 21 dB, crosstalk lock settings; RTL with the canceller: 103 slips and 24 exits from `TRACK` over 28 beam points, 4 and 2 on beam 1, 13 and 2 on beam 2; inner-beam taps settled by bits 6,040 to 8,020 where no slip came after 17 dB (25,030 on beam 2 at 17 dB) | `make xtalk-rtl XTALK_JOBS=4` |
